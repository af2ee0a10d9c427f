# ============================================================================
# rtl_netlist.tcl : elaborated RTL written out for Icarus
# ============================================================================
yosys read_slang -f $::env(SKW_RTL_LIST) --top skw_top -G M=$::env(SKW_M) -G N=$::env(SKW_N)
yosys hierarchy -check -top skw_top
yosys proc
yosys flatten
yosys opt_clean

# write_verilog leaves these multiplexer cells as instances that Icarus
# has no model of, so they are mapped to plain logic first
yosys bmuxmap
yosys demuxmap
yosys bwmuxmap
yosys opt_clean

yosys write_verilog -noattr $::env(SKW_NETLIST)
