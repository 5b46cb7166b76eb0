# =============================================================================
# constraint.sdc : 450 MHz clock and port budgets
# =============================================================================
set clk_period 2222
set clk_port   [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# =============================================================================
# Virtual clock
# =============================================================================
# Port delays are taken from a virtual clock, because the piece on the other
# side of each port launches and captures behind a tree of its own. Both
# clocks carry the same ideal latency until the tree is built. After clock-tree
# synthesis syn/cts_latency.tcl gives the virtual clock the mean clock arrival
# of this piece as source latency, the only latency a virtual clock keeps once
# the flow marks the clocks propagated.
create_clock -name io_clock -period $clk_period
set_clock_latency 300 [get_clocks {core_clock io_clock}]

# =============================================================================
# Port budgets
# =============================================================================
# Every port has one arrival time at its boundary, a fraction of the period.
# The sender meets it (output delay = period - arrival) and the receiver
# starts from it (input delay = arrival), so the two sides of a flop-to-flop
# boundary, and every piece of a pass-through chain, share one period.
#
# A piece finds its pass-through ports from its own netlist. A port that
# reaches or is reached from the other side of the piece through logic alone
# arrives at 0.45 on an input and leaves at 0.55 on an output, every other
# port arrives at 0.55 on an input and leaves at 0.45 on an output. This holds
# at every boundary except between two pass-through ports, and those chains
# take the fractions of the table below on both sides.
set pass_input   0.45
set pass_output  0.55
set flop_input   0.55
set flop_output  0.45

# Reset leaves its synchronizer outside the pieces and takes a quarter period
set reset_input  0.25

# Chains of pass-through pieces, and pass-through paths longer than the 0.10
# of the period left by the fractions above. Each boundary of a chain takes
# the same arrival on both of its sides.
set chain_arrival {
  ptd_derm_bytes_flat {
    avail* 0.20 consume* 0.65
  }
  ptd_derm_expand_flat {
    in_avail* 0.20 harq_avail* 0.20 row_room* 0.20 combine* 0.20
    in_consume* 0.65 harq_consume* 0.65 chunk_ready* 0.65
  }
  ptd_derm_wb_flat {
    chunk_valid* 0.30 chunk_region* 0.30 chunk_slot* 0.30 chunk_upper* 0.30 chunk_bank* 0.30
    re 0.55 rbank* 0.55 rrow* 0.55 ncb* 0.15
    done 0.55 harq_wr_data_valid* 0.55 harq_wr_data_last* 0.55
  }
  ptd_derm_body_flat {
    *u_expand.row_room* 0.20 *u_expand.combine* 0.20 *u_expand.chunk_ready* 0.65
    *u_wb.chunk_valid* 0.30 *u_wb.chunk_region* 0.30 *u_wb.chunk_slot* 0.30
    *u_wb.chunk_upper* 0.30 *u_wb.chunk_bank* 0.30
    *u_wb.re 0.55 *u_wb.rbank* 0.55 *u_wb.rrow* 0.55 *u_wb.ncb* 0.15
    llr_re 0.70 llr_rbank* 0.70 llr_rrow* 0.70
  }
  ptd_llr_store_flat {
    load_re 0.70 load_rbank* 0.70 load_rrow* 0.70
  }
  ptd_csr_flat {
    regs_busy* 0.20 regs_cpl_err_index* 0.20 regs_cpl_err_resp* 0.20 regs_cpl_err_valid* 0.20
    regs_irq_status* 0.20 regs_cpl_prod* 0.20 regs_ring_cons* 0.20
    regs_cpl_reset* 0.75 regs_cpl_cons_write* 0.75
  }
  ptd_job_queue_flat {
    regs_busy* 0.20 regs_cpl_err_index* 0.20 regs_cpl_err_resp* 0.20 regs_cpl_err_valid* 0.20
    regs_irq_status* 0.20 regs_cpl_prod* 0.20 regs_ring_cons* 0.20
    regs_cpl_reset* 0.75 regs_cpl_cons_write* 0.75
  }
  ptd_siso_engine {
    out_* 0.35 busy* 0.35
  }
  ptd_array_body_flat {
    *u_engine.out_* 0.35 *u_engine.busy* 0.35 half_job_switch* 0.20
  }
  ptd_iter_ctrl_flat {
    half_job_switch* 0.20 half_half_start* 0.20 half_constituent* 0.20
  }
  ptd_perm_net_flat {
    half_job_switch* 0.20 half_half_start* 0.20 addr_ready 0.40
  }
  ptd_agu_body_flat {
    half_job_switch* 0.20 half_half_start* 0.20 half_constituent* 0.20 addr_ready 0.40
    *u_table.read_en* 0.70 *u_table.read_beat* 0.70
  }
  ptd_agu_table_flat {
    read_en* 0.70 read_beat* 0.70
  }
  ptd_dma_body_flat {
    *u_rd.g_client*.beat_valid* 0.25 *u_rd.g_client*.beat_resp* 0.25
    *u_wr.g_client*.resp_valid* 0.25 *u_wr.g_client*.resp_code* 0.25
    *g_client*.issue_valid* 0.50 *g_client*.issue_grant* 0.75
  }
  ptd_dma_rd_clients_flat {
    beat_valid* 0.25 beat_resp* 0.25 issue_valid* 0.50 issue_grant* 0.75
  }
  ptd_dma_wr_clients_flat {
    resp_valid* 0.25 resp_code* 0.25 issue_valid* 0.50 issue_grant* 0.75
  }
}

# Earliest change of every port after the edge. The sender holds its outputs
# to it and the receiver counts on it, at both corners.
set hold_floor 25

set piece   [expr { [info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "" }]
set inputs  [delete_from_list [all_inputs] $clk_port]
set outputs [all_outputs]
set chain   [expr { [dict exists $chain_arrival $piece] ? [dict get $chain_arrival $piece] : {} }]

# Pass-through ports
set pass {}
foreach pin [get_fanin -to $outputs -startpoints_only -flat] {
  if { [get_property $pin is_port] } {
    dict set pass [get_full_name $pin] 1
  }
}
foreach pin [get_fanout -from $inputs -endpoints_only -flat] {
  if { [get_property $pin is_port] } {
    dict set pass [get_full_name $pin] 1
  }
}

proc port_arrival { name pass chain default_pass default_flop } {
  foreach { pattern arrival } $chain {
    if { [string match $pattern $name] } {
      return $arrival
    }
  }
  return [expr { [dict exists $pass $name] ? $default_pass : $default_flop }]
}

# Delays
foreach port $inputs {
  set name [get_full_name $port]
  if { $name eq "rst_n" } {
    set arrival $reset_input
  } else {
    set arrival [port_arrival $name $pass $chain $pass_input $flop_input]
  }
  set_input_delay -max [expr { $clk_period * $arrival }] -clock io_clock $port
  set_input_delay -min $hold_floor -clock io_clock $port
}
foreach port $outputs {
  set arrival [port_arrival [get_full_name $port] $pass $chain $pass_output $flop_output]
  set_output_delay -max [expr { $clk_period * (1.0 - $arrival) }] -clock io_clock $port
  set_output_delay -min [expr { -$hold_floor }] -clock io_clock $port
}

# =============================================================================
# Port drive and load
# =============================================================================
# A boundary net is driven by a small buffer of the neighbour and loads a few
# of its gates
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.0 $outputs
