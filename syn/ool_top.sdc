# Oolite-DEMOD timing constraints
#
# Times are in picoseconds, the unit of the ASAP7 cell libraries.

# Clock frequencies in MHz give the periods in picoseconds
set core_period [expr {1.0e6 / 360.0}]
set adc_period [expr {1.0e6 / 20.3685}]
set casc_rx_period [expr {1.0e6 / 60.0}]

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name adc_clk -period $adc_period [get_ports adc_clk]
create_clock -name casc_rx_clk -period $casc_rx_period [get_ports casc_rx_clk]
set_clock_uncertainty -setup 50 [all_clocks]

# Hold takes its own, smaller uncertainty. Jitter does not move a same-edge
# hold check, and the clock tree is propagated after CTS. The 50 ps setup
# margin applied to hold made the clock tree stage insert about 112,000 hold
# buffers, a third of the small build.
set_clock_uncertainty -hold 10 [all_clocks]

# The domains meet only through synchronizers and async FIFOs, and every path
# between them is bounded under Clock crossings below. No clock groups are
# declared, because they would override those bounds.

# Port delays: a fifth of the period at most, a fiftieth at least
proc port_delays {kind clock period ports} {
  if {[llength $ports] == 0} {
    return
  }
  set_${kind}_delay -clock $clock -max [expr {$period / 5.0}] $ports
  set_${kind}_delay -clock $clock -min [expr {$period / 50.0}] $ports
}

set core_inputs [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* \
  s_apb_pwdata* s_apb_pstrb* s_apb_pprot* m_axis_tready}]
set core_outputs [get_ports {s_apb_pready s_apb_prdata* s_apb_pslverr m_axis_tvalid \
  m_axis_tdata* m_axis_tlast m_axis_tuser* irq}]
port_delays input clk $core_period $core_inputs
port_delays output clk $core_period $core_outputs
port_delays input adc_clk $adc_period [get_ports {adc_rst_n adc_data*}]
port_delays output adc_clk $adc_period [get_ports {tuner_gain*}]
port_delays input casc_rx_clk $casc_rx_period [get_ports {casc_rx_rst_n}]

# The slave changes cascade data half-way between forwarded rising edges. A
# window from a third to two thirds of the period after the rising edge covers
# the slave's output window and the board skew between clock and data.
set casc_rx_inputs [get_ports {casc_rx_data* casc_rx_valid}]
set_input_delay -clock casc_rx_clk -max [expr {$casc_rx_period * 2.0 / 3.0}] $casc_rx_inputs
set_input_delay -clock casc_rx_clk -min [expr {$casc_rx_period / 3.0}] $casc_rx_inputs

# Reset inputs assert asynchronously and are released through the reset
# synchronizers, so no path starts at them.
set_false_path -from [get_ports {rst_n adc_rst_n casc_rx_rst_n}]

# Time the forwarded cascade clock and its data against clk
#
# casc_tx_clk is clk divided by 6 and leaves a core register like the data,
# so no generated clock is declared. The data registers change on the clk edge
# half-way between forwarded rising edges, three core periods from either
# rising edge. Each output must change between 56 ps before and 2,222 ps
# after its clk edge, so the skew between the clock and any data bit at the
# pins stays under one core period, well inside the three periods of setup
# and hold that the receiver sees.
port_delays output clk $core_period [get_ports {casc_tx_clk casc_tx_data* casc_tx_valid}]

# Clock crossings
#
# Each bound counts the data path alone (-ignore_clock_latency), because the
# clock trees of unrelated clocks have no common edge. A path between two
# clocks that no bound below covers is timed as a synchronous path, and the
# corner report lists it as unbounded.

# Find a cell in the hierarchy or in a flat netlist whose names join the levels with dots
proc crossing_cells {path} {
  set cells [get_cells -quiet $path]
  if {[llength $cells] == 0} {
    set cells [get_cells -quiet [string map {/ .} $path]]
  }
  return $cells
}

proc crossing_bound {bound from to} {
  set_max_delay $bound -ignore_clock_latency -from $from -to $to
}

set sample_fifo u_adc_bridge/u_sample_fifo
set link_fifo u_casc_rx/u_link_fifo

# Gray pointers. A pointer can step on consecutive edges of the clock that
# launches it, so its bits must all arrive within one period of that clock, or
# the synchronizer could take a mix of two codes that is neither.
crossing_bound $adc_period [get_clocks adc_clk] [crossing_cells $sample_fifo/u_wr_pointer_sync/meta_reg*]
crossing_bound $core_period [get_clocks clk] [crossing_cells $sample_fifo/u_rd_pointer_sync/meta_reg*]
crossing_bound $casc_rx_period [get_clocks casc_rx_clk] [crossing_cells $link_fifo/u_wr_pointer_sync/meta_reg*]
crossing_bound $core_period [get_clocks clk] [crossing_cells $link_fifo/u_rd_pointer_sync/meta_reg*]

# Held data. A FIFO word and a handshake's snapshot change on the edge that
# raises their pointer or request, and the far side takes them no earlier than
# two of its own periods later. One period of the capturing clock leaves half
# of that margin.
crossing_bound $core_period [crossing_cells $sample_fifo/mem_reg*] [get_clocks clk]
crossing_bound $core_period [crossing_cells $link_fifo/mem_reg*] [get_clocks clk]
crossing_bound $core_period [crossing_cells u_adc_bridge/adc_status_hold_reg*] [get_clocks clk]
crossing_bound $adc_period [crossing_cells u_adc_bridge/cfg_hold_reg*] [get_clocks adc_clk]

# Single-bit levels, toggles, requests and acknowledges need no skew bound. One
# period of the capturing clock keeps each synchronizer's latency at the two or
# three edges that the handshakes and break detection count on.
foreach sync {u_adc_rst_sync u_overflow_sync u_cfg_ack_sync u_status_req_sync} {
  crossing_bound $core_period [get_clocks adc_clk] [crossing_cells u_adc_bridge/$sync/meta_reg*]
}
foreach sync {u_cfg_req_sync u_status_ack_sync} {
  crossing_bound $adc_period [get_clocks clk] [crossing_cells u_adc_bridge/$sync/meta_reg*]
}
crossing_bound $core_period [get_clocks casc_rx_clk] [crossing_cells u_casc_rx/u_link_rst_sync/meta_reg*]
crossing_bound $adc_period [get_clocks clk] [crossing_cells $sample_fifo/u_peer_rst_sync/meta_reg*]
crossing_bound $casc_rx_period [get_clocks clk] [crossing_cells $link_fifo/u_peer_rst_sync/meta_reg*]

# Either side's reset clears both reset synchronizers of an async FIFO through
# their asynchronous pins. The release is retimed by the synchronizer, so one
# period of the capturing clock only keeps it within the edges counted above.
crossing_bound $core_period [get_clocks adc_clk] [crossing_cells $sample_fifo/u_m_rst_sync/chain_reg*]
crossing_bound $adc_period [get_clocks clk] [crossing_cells $sample_fifo/u_s_rst_sync/chain_reg*]
crossing_bound $core_period [get_clocks casc_rx_clk] [crossing_cells $link_fifo/u_m_rst_sync/chain_reg*]
crossing_bound $casc_rx_period [get_clocks clk] [crossing_cells $link_fifo/u_s_rst_sync/chain_reg*]

# A synchronizer's first stage takes whatever arrives, and unrelated clocks
# have no edge to hold against, so no hold check crosses between clocks.
foreach from_clock {clk adc_clk casc_rx_clk} {
  foreach to_clock {clk adc_clk casc_rx_clk} {
    if {$from_clock ne $to_clock} {
      set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
    }
  }
}
