# Flattens a file list: nested -f lists are expanded and comments dropped. With -v stubs=DIR, a
# source that does not exist is taken from DIR when DIR holds a file of the same name.

function take(list,    line, file, base) {
  if ((getline line < list) < 0) {
    print "flist: cannot read " list > "/dev/stderr"
    failed = 1
    return
  }
  do {
    sub(/[ \t]*\/\/.*$/, "", line)
    sub(/^[ \t]+/, "", line)
    sub(/[ \t]+$/, "", line)
    if (line == "" || line ~ /^#/) continue
    if (line ~ /^-f[ \t]/) {
      file = line
      sub(/^-f[ \t]+/, "", file)
      take(file)
      continue
    }
    if (line ~ /\.s?v$/ && stubs != "" && system("test -e '" line "'") != 0) {
      base = line
      sub(/.*\//, "", base)
      if (system("test -e '" stubs "/" base "'") == 0) line = stubs "/" base
    }
    print line
  } while ((getline line < list) > 0)
  close(list)
}

BEGIN {
  failed = 0
  take(ARGV[1])
  exit failed
}
