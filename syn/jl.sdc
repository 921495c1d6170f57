# Juneau-LPM constraints for jl_top and for each unit laid out on its own,
# times in ps and loads in fF as in the ASAP7 cell libraries

set design [current_design]
catch {set design [get_full_name $design]}

# clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# A path between two units is timed in two halves, each in its own unit's
# layout. The sender ends it at its output delay X and keeps 1667 - X for its
# logic, and the receiver starts it at its input delay Y and keeps 1667 - Y.
# The halves only add up to a path that fits when X + Y covers the period,
# the wire between the two units and the clock skew between them, so
# port_pair refuses a pair that does not.
set port_wire 100
set port_skew 50

# For hold, the sender keeps its shortest path to every port at port_shortest
# or more (a register and its output gate take about 40 ps at BC), and the
# receiver counts on no more than that, less the skew.
set port_shortest 30

set port_groups {}

proc port_pair {name patterns output_delay input_delay} {
  global clk_period port_wire port_skew port_groups
  set least [expr {$clk_period + $port_wire + $port_skew}]
  if {$output_delay + $input_delay < $least} {
    error "port group $name: $output_delay + $input_delay ps is under $least ps"
  }
  lappend port_groups [list $name $patterns $output_delay $input_delay]
}

# Ports are named <sender>_<receiver>_*. A port takes the first group that
# names it, so single ports stand ahead of the group they would fall into.
# A port straight off a register gets X = 1417, which leaves the sender
# 250 ps for clock to output, its port buffer and the skew inside its unit.
# Outside the block every port meets a register, which gets the same share.

# lookups, from registers (idx_req_hold_req through one gate)
port_pair req_rob {req_rob_*} 1417 400
port_pair req_idx {req_idx_*} 1417 400
port_pair req_bf {req_bf_*} 1417 400
port_pair idx_bf {idx_bf_*} 1417 400
port_pair idx_req {idx_req_*} 1417 400
port_pair bf_prb {bf_prb0_* bf_prb1_*} 1417 400
port_pair bf_rob {bf_rob0_* bf_rob1_*} 1417 400
port_pair bf_req {bf_req_*} 1417 400
port_pair prb_req {prb_req_*} 1417 400
port_pair rob_prb {rob_prb_*} 1417 400
port_pair rob_req {rob_req_*} 1417 400

# The probe lanes drive their results from the decision register through
# the fast-result select, and jl_rob compares the slot with its head and
# merges the result into the output buffer in the same cycle.
port_pair prb_rob {prb_rob0_* prb_rob1_*} 1067 750

# repair queues
# Both queue heads come through a read select in the sender, and jl_upd
# picks its next job from them.
port_pair idx_upd {idx_upd_*} 1217 600
port_pair bf_upd {bf_upd_*} 1217 600

# The engine's ready for each queue comes out of its job pick, which looks
# at the heads of both queues and at s_cmd_tvalid in the same cycle. The
# pair leaves jl_upd 617 ps for the path through it, and the pop in the
# sender is a few gates.
port_pair repair_ready {upd_idx_bad_ready upd_bf_perr_ready} 450 1367

# engine requests
# Each request is one register with a large fan-out in both units, and the
# jl_idx walk decodes the op code and length behind it.
port_pair upd_idx {upd_idx_*} 1317 500
port_pair upd_bf {upd_bf_*} 1367 450

# The hash-table request is the relocation engine's or the command's,
# chosen by one select bit, and jl_prb encodes the write word and steers
# the bank address to the RAMs.
port_pair upd_prb {upd_prb_*} 1267 550

port_pair prb_upd {prb_upd_*} 1417 400
port_pair rob_upd {rob_upd_*} 1417 400

# registers, errors and statistics
# csr_lkp_enable also depends on the engine's init flags, which pass jl_csr
# and then jl_req on their way to s_lkp_tready. The pair leaves jl_csr 200 ps
# and jl_req 367 ps for the path through each.
port_pair csr_lkp_enable {csr_lkp_enable} 917 900
port_pair upd_csr {upd_csr_*} 1267 550

# The configuration outputs are registers behind a clamp.
port_pair csr {csr_*} 1317 500
port_pair errors {*_err_*} 1417 400
# Statistics events feed a short add ahead of a register in jl_csr, so the
# sender gets 100 ps more for a register that can sit far from its port.
port_pair statistics {*_stat_*} 1317 500

# The synchronized reset comes from the flop of jl_rst_sync and the reset
# tree of the whole block, which get 450 ps.
port_pair reset {rst_n} 1217 600

# outside the block
port_pair lookup_in {s_lkp_tvalid s_lkp_tdata} 1417 400
port_pair lookup_ready {s_lkp_tready} 400 1417
port_pair response_out {m_rsp_tvalid m_rsp_tdata} 400 1417
port_pair response_ready {m_rsp_tready} 1417 400
port_pair command_in {s_cmd_tvalid s_cmd_tdata} 1417 400
port_pair command_ready {s_cmd_tready} 400 1417
port_pair status_out {m_sts_tvalid m_sts_tdata} 400 1417
port_pair status_ready {m_sts_tready} 1417 400
port_pair register_in {s_axil_awvalid s_axil_awaddr s_axil_awprot s_axil_wvalid
  s_axil_wdata s_axil_wstrb s_axil_bready s_axil_arvalid s_axil_araddr s_axil_arprot
  s_axil_rready} 1417 400
port_pair register_out {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp
  s_axil_arready s_axil_rvalid s_axil_rdata s_axil_rresp} 400 1417
port_pair memory_in {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid m_axi_bresp
  m_axi_arready m_axi_rvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast} 1417 400
port_pair memory_out {m_axi_awvalid m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize
  m_axi_awburst m_axi_wvalid m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_bready
  m_axi_arvalid m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst
  m_axi_rready} 400 1417
port_pair interrupt {irq} 400 1417

# Inputs of the design take the receiver's side of their group and outputs
# the sender's. Extra options (a reference pin) go to every delay.
proc budget_ports {args} {
  global port_groups port_shortest port_skew

  set ports [dict create]
  set missing {}
  foreach port [concat [delete_from_list [all_inputs] [get_ports clk]] [all_outputs]] {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name {} bus
    set found 0
    foreach group $port_groups {
      foreach pattern [lindex $group 1] {
        if {[string match $pattern $bus]} {
          set found 1
          break
        }
      }
      if {$found} {
        dict lappend ports [lindex $group 0] $port
        break
      }
    }
    if {!$found} {
      lappend missing $name
    }
  }
  if {[llength $missing] > 0} {
    error "ports without a budget: [lrange $missing 0 19]"
  }

  foreach group $port_groups {
    lassign $group name patterns output_delay input_delay
    if {![dict exists $ports $name]} {
      continue
    }
    set inputs {}
    set outputs {}
    foreach port [dict get $ports $name] {
      if {[get_property $port direction] eq "input"} {
        lappend inputs $port
      } else {
        lappend outputs $port
      }
    }
    if {[llength $inputs] > 0} {
      set_input_delay -max $input_delay -clock clk {*}$args $inputs
      set_input_delay -min [expr {$port_shortest - $port_skew}] -clock clk {*}$args $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max $output_delay -clock clk {*}$args $outputs
      set_output_delay -min [expr {-$port_shortest}] -clock clk {*}$args $outputs
    }
  }
}
budget_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2 [all_outputs]

# reset
# Until the flow has buffered it, the synchronized reset is one net to every
# register, so its recovery and removal checks are left out of synthesis and
# placement. syn/reset_timing.tcl takes this exception back ahead of the clock
# tree, and the layout is signed off with the reset timed.
set_false_path -to [all_registers -async_pins]

# At the top level rst_n is asserted asynchronously and released through
# jl_rst_sync, so the path from the port is never timed. A unit gets the
# synchronized reset on its rst_n port, which is timed like any other input.
if {$design eq "jl_top"} {
  set_false_path -from [get_ports rst_n]
}
