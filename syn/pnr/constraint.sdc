# ============================================================================
# constraint.sdc : clock and port timing of one unit
# ============================================================================
set clock_period      1876
set input_max         375
set input_min         20
set output_max        375
set output_min        20

# Routed clock insertion delay of the units, earliest at the fast corner and
# latest at the slow corner, per configuration (M_N)
set insertion_envelope [dict create \
  2_12 {30 225} \
  2_14 {50 290}]

# ============================================================================
# Ports of skw_top per unit
# ============================================================================
# These ports are timed exactly as the block constraints time them. Every unit
# has an entry, empty where no port of the unit is a port of skw_top.
set block_ports [dict create \
  skw_capture     {adc_cap_word_i adc_cap_valid_i adc_cap_early_i} \
  skw_sched       {sched_div_skip_q} \
  skw_og_cal      {} \
  skw_coarse_corr {} \
  skw_fine_corr   {} \
  skw_output      {axis_skw_tready_i skw_axis_tdata_o skw_axis_tuser_o skw_axis_tvalid_o} \
  skw_corr_bank   {} \
  skw_solver      {} \
  skw_supervisor  {} \
  skw_regfile     {apb_skw_psel_i apb_skw_penable_i apb_skw_pwrite_i apb_skw_paddr_i apb_skw_pwdata_i \
                   apb_skw_pstrb_i skw_apb_prdata_o skw_apb_pready_o skw_apb_pslverr_o skw_irq_o} \
  skw_coef_store  {} \
  skw_coef_banks  {}]

set unit $::env(DESIGN_NAME)
if {![dict exists $block_ports $unit]} {
  error "constraint.sdc: unit $unit has no entry in the list of block ports"
}

set config $::env(SKW_M)_$::env(SKW_N)
if {![dict exists $insertion_envelope $config]} {
  error "constraint.sdc: configuration $config has no insertion delay envelope"
}
lassign [dict get $insertion_envelope $config] insertion_early insertion_late

# ============================================================================
# Clocks
# ============================================================================
create_clock -name clk -period $clock_period [get_ports clk_i]

# The far side of an inner port is a flop of another unit, whose clock arrives
# anywhere in the envelope. Setup launches late and captures early, hold the
# reverse.
create_clock -name clk_port -period $clock_period
set_clock_latency -source -early $insertion_early [get_clocks clk_port]
set_clock_latency -source -late  $insertion_late  [get_clocks clk_port]

# ============================================================================
# Port classes
# ============================================================================
set block_inputs  {}
set block_outputs {}
set inner_inputs  {}
set inner_outputs {}
set found         {}

foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set base [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {[lsearch -exact [dict get $block_ports $unit] $base] >= 0} {
      dict set found $base 1
      lappend block_${direction}s $port
    } else {
      lappend inner_${direction}s $port
    }
  }
}

foreach name [dict get $block_ports $unit] {
  if {![dict exists $found $name]} {
    error "constraint.sdc: block port $name is not a port of $unit"
  }
}

# ============================================================================
# Port delays
# ============================================================================
# block ports from the real clock edge
if {[llength $block_inputs]} {
  set_input_delay  -max $input_max  -clock clk $block_inputs
  set_input_delay  -min $input_min  -clock clk $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -max $output_max -clock clk $block_outputs
  set_output_delay -min $output_min -clock clk $block_outputs
}

# In the block every unit's rst_ni is driven by the last flop of the top
# level's reset synchronizer, so it is an inner port like the data ports, and
# its delays time recovery and removal on every asynchronous reset pin.
if {[llength $inner_inputs]} {
  set_input_delay  -max $input_max  -clock clk_port $inner_inputs
  set_input_delay  -min $input_min  -clock clk_port $inner_inputs
}
if {[llength $inner_outputs]} {
  set_output_delay -max $output_max -clock clk_port $inner_outputs
  set_output_delay -min $output_min -clock clk_port $inner_outputs
}
