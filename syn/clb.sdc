# times in ps, the kit's library unit

set tck_period 20000
set pclk_period 4000
set bist_period 2500
set func_period 1000

# dom_clk insertion delay from func_clk and from bist_clk, at both corners
set func_insertion_min 25
set func_insertion_max 200
set bist_insertion_min 50
set bist_insertion_max 400

# crossing path delays, clock latency excluded
set to_bist_max 1250
set to_master_max 625
set to_func_max 500
set payload_max 2500
set response_max 4000
set safe_level_max 2500

create_clock -name tck -period $tck_period [get_ports tck]
create_clock -name pclk -period $pclk_period [get_ports pclk]
create_clock -name bist_clk -period $bist_period [get_ports bist_clk]

set num_domains [llength [get_ports {func_clk[*]}]]
set func_clocks {}

# dom_clk clocks at the or cell behind the two clock gates
# each dom_clk carries either its func_clk or bist_clk, never both at once
for {set domain 0} {$domain < $num_domains} {incr domain} {
  set func_port [get_ports "func_clk\[$domain\]"]
  set dom_port [get_ports "dom_clk\[$domain\]"]
  set or_output [get_pins -of_objects [get_nets "dom_clk\[$domain\]"] -filter "direction == output"]
  create_clock -name func_clk_$domain -period $func_period $func_port
  create_generated_clock -name dom_func_$domain -source $func_port \
    -master_clock func_clk_$domain -divide_by 1 -add $or_output
  create_generated_clock -name dom_bist_$domain -source [get_ports bist_clk] \
    -master_clock bist_clk -divide_by 1 -add $or_output
  set_clock_groups -physically_exclusive -group dom_func_$domain -group dom_bist_$domain

  # the port carries a clock, so its insertion delay is bounded as a path from
  # the generated clocks, which the timer starts at their full source latency
  # once clocks are propagated
  set_min_delay $func_insertion_min -from [get_clocks dom_func_$domain] -to $dom_port
  set_max_delay $func_insertion_max -from [get_clocks dom_func_$domain] -to $dom_port
  set_min_delay $bist_insertion_min -from [get_clocks dom_bist_$domain] -to $dom_port
  set_max_delay $bist_insertion_max -from [get_clocks dom_bist_$domain] -to $dom_port

  lappend func_clocks func_clk_$domain
}

# port timing
# max is 30 percent of the period. Min is 5 percent of the period at the
# inputs, and a 20 ps hold of the receiving flop at the outputs.
proc port_delay {clock period inputs outputs} {
  set max [expr {0.3 * $period}]
  set input_min [expr {0.05 * $period}]
  set output_min -20
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max $max [get_ports $inputs]
    set_input_delay -clock $clock -min $input_min [get_ports $inputs]
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max $max [get_ports $outputs]
    set_output_delay -clock $clock -min $output_min [get_ports $outputs]
  }
}

port_delay tck $tck_period {tms tdi trst_n} {tdo tdo_oe}
port_delay tck $tck_period \
  {lane_rx_test_p[*] lane_rx_test_n[*] core_out[*] core_oe[*] pad_in[*]} \
  {lane_tx_test_en[*] lane_tx_test_data[*] lane_tx_hiz lane_ac_mode lane_rx_init core_in[*] pad_out[*] pad_oe[*]}
port_delay pclk $pclk_period \
  {presetn psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]} \
  {prdata[*] pready pslverr irq}
port_delay bist_clk $bist_period \
  {bist_rst_n scan_en scan_in[*] chain_out[*]} \
  {bist_done bist_pass scan_out[*] chain_in[*] cut_scan_en cut_test_mode}

# presetn and bist_rst_n are released through synchronizers, and trst_n is
# released with TMS high, which holds every tck flop at its reset value
set_false_path -from [get_ports {trst_n presetn bist_rst_n}]

# clock domain crossings
# The clocks are unrelated, so each crossing gets a maximum delay from its
# launching flop in place of an asynchronous clock group, which would override
# the bound. Hold across a crossing is not timed, because no edge of one clock
# is tied to an edge of the other. Every receiving flop is a synchronizer, or
# samples a value held for two or more of its own periods.
proc bound_crossing {delay from to} {
  set_max_delay $delay -ignore_clock_latency -from $from -to $to
  set_false_path -hold -from $from -to $to
}

foreach master {tck pclk} {
  bound_crossing $to_bist_max [get_clocks $master] [get_clocks bist_clk]
  bound_crossing $to_master_max [get_clocks bist_clk] [get_clocks $master]
}
foreach func_clock $func_clocks {
  bound_crossing $to_bist_max [get_clocks $func_clock] [get_clocks bist_clk]
  bound_crossing $to_func_max [get_clocks bist_clk] [get_clocks $func_clock]
}

# held values
# The payload and the response are used only a synchronizer's latency after
# their request or acknowledge, so they get looser bounds from their own
# registers. A pattern that matches no register stops the run, because it
# would leave these paths on the tighter clock bound without a word.
proc held_registers {pattern} {
  set cells [get_cells $pattern]
  if {[llength $cells] == 0} {
    error "no register matches $pattern"
  }
  return $cells
}

set_max_delay $payload_max -ignore_clock_latency \
  -from [held_registers *engine_payload*] -to [get_clocks bist_clk]
set_max_delay $response_max -ignore_clock_latency \
  -from [held_registers *_responder.rsp*] -to [get_clocks {tck pclk}]

# the lbist safe level reaches three outputs timed on tck, so its bound takes
# in their output delay
set_max_delay [expr {$safe_level_max + 0.3 * $tck_period}] -ignore_clock_latency \
  -from [held_registers *lbist_safe*] -to [get_ports {pad_oe[*] core_in[*] lane_tx_hiz}]
