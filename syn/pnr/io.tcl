# Pin sides by interface

proc interface_ports {patterns} {
  set names {}
  foreach port [get_ports $patterns] {
    lappend names [get_full_name $port]
  }
  return $names
}

# Clock, reset and configuration bus on the left
set_io_pin_constraint -region left:* \
  -pin_names [interface_ports {clk rst_n psel penable pwrite paddr* pwdata* prdata* pready pslverr irq}]

# Frame strobe and status records from the receiver at the bottom
set_io_pin_constraint -region bottom:* -pin_names [interface_ports {fs_* st_*}]

# Map records to the transmitter on the right
set_io_pin_constraint -region right:* -pin_names [interface_ports {rec_* map_*}]

# Quiet-window requests and hints at the top
set_io_pin_constraint -region top:* -pin_names [interface_ports {qw_* hint_*}]
