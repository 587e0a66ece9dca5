# Pin sides by interface

proc interface_ports {patterns} {
  set names {}
  foreach port [get_ports $patterns] {
    lappend names [get_full_name $port]
  }
  return $names
}

# Clock, reset, configuration bus and descriptors on the left
set_io_pin_constraint -region left:* \
  -pin_names [interface_ports {clk rst_n psel penable pwrite paddr* pwdata* prdata* pready pslverr irq desc_*}]

# Words from the PHY adaptation at the bottom
set_io_pin_constraint -region bottom:* -pin_names [interface_ports {phy_*}]

# XGEM frames on the right
set_io_pin_constraint -region right:* -pin_names [interface_ports {xg_*}]

# Status records, PLOAMu messages and burst reports at the top
set_io_pin_constraint -region top:* -pin_names [interface_ports {st_* pl_* br_*}]
