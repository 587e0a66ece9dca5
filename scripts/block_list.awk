# Keeps the regression lines of one block. A line "# block: NAME" opens that block's section;
# lines ahead of the first such line belong to the allocator (dba).

BEGIN {
  current = "dba"
}

/^#[ \t]*block:/ {
  current = $3
  next
}

current == block {
  print
}
