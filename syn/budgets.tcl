# =============================================================================
# budgets.tcl : port delays of a unit timed alone
# =============================================================================

# -----------------------------------------------------------------------------
# Splits other than 30/70
# -----------------------------------------------------------------------------

# Design, port and its external delay as a fraction of the period. An output
# of the sender and the matching input of the receiver are listed together,
# and the two fractions add up to at most one. Each split is given with its
# reason in the timing budget section of the microarchitecture document.
set stv_budget_splits {
  {stv_data          sdb_rd_grant_o   0.40}
  {stv_req           sdb_rd_grant_i   0.60}
  {stv_data          sdb_wr_grant_o   0.40}
  {stv_req           sdb_wr_grant_i   0.60}
  {stv_req_sdb       rd_grant_i       0.60}
  {stv_req_sdb       wr_grant_i       0.60}

  {stv_req_load_pipe sdb_query_o         0.80}
  {stv_req_sdb       query_i             0.20}
  {stv_req_sdb       forward_o           0.50}
  {stv_req_load_pipe sdb_forward_i       0.50}
  {stv_req_load_pipe sdb_early_query_o   0.55}
  {stv_req_sdb       early_query_i       0.45}
  {stv_req_sdb       early_forward_o     0.25}
  {stv_req_load_pipe sdb_early_forward_i 0.75}

  {stv_wb            snp_read_rsp_o   0.45}
  {stv_snp           wb_read_rsp_i    0.55}

  {stv_req           lookup_valid_o   0.50}
  {stv_req           lookup_req_o     0.50}
  {stv_req_load_pipe lookup_valid_o   0.50}
  {stv_req_load_pipe lookup_req_o     0.50}
  {stv_tag           lookup_valid_i   0.50}
  {stv_tag           lookup_req_i     0.50}
  {stv_sig           lookup_valid_i   0.50}
  {stv_sig           lookup_req_i     0.50}

  {stv_tag           lookup_rsp_o     0.60}
  {stv_req           lookup_rsp_i     0.40}
  {stv_req_load_pipe lookup_rsp_i     0.40}
  {stv_req_store_pipe lookup_rsp_i    0.40}
  {stv_mshr          lookup_rsp_i     0.40}
  {stv_snp           lookup_rsp_i     0.40}

  {stv_req           ld_bank_valid_o  0.50}
  {stv_req           ld_row_o         0.50}
  {stv_req           ld_dirty_o       0.50}
  {stv_req_load_pipe bank_valid_o     0.50}
  {stv_req_load_pipe row_o            0.50}
  {stv_req_load_pipe dirty_o          0.50}
  {stv_data          ld_bank_valid_i  0.50}
  {stv_data          ld_row_i         0.50}
  {stv_data          ld_dirty_i       0.50}

  {stv_data          ld_code_o        0.50}
  {stv_data          ld_syndrome_nz_o 0.35}
  {stv_req           ld_code_i        0.50}
  {stv_req           ld_syndrome_nz_i 0.65}
  {stv_req_load_pipe code_i           0.50}
  {stv_req_load_pipe syndrome_nz_i    0.65}

  {stv_abt           txop_ready_o     0.60}
  {stv_req           txop_ready_i     0.40}
  {stv_req_store_pipe txop_ready_i    0.40}

  {stv_abt           thread_end_o      0.30}
  {stv_req           thread_end_i      0.70}
  {stv_req_load_pipe thread_end_i      0.70}

  {stv_txs           sig_insert_valid_o 0.90}
  {stv_txs           sig_insert_o       0.90}
  {stv_sig           txs_insert_valid_i 0.10}
  {stv_sig           txs_insert_i       0.10}

  {stv_txs           parity_error_o     0.90}
  {stv_abt           txs_parity_error_i 0.10}

  {stv_wb            fab_req_valid_o    0.60}
  {stv_fab           wb_req_valid_i     0.40}

  {stv_mshr           miss_accept_o     0.85}
  {stv_req            miss_accept_i     0.15}
  {stv_req_load_pipe  miss_accept_i     0.15}
  {stv_req_store_pipe miss_accept_i     0.15}
  {stv_tag           state_set_o        0.35}
  {stv_txs           state_set_i        0.65}

  {stv_txs           state_o            0.80}
  {stv_txs           state_error_o      0.80}
  {stv_tag           state_i            0.20}
  {stv_tag           state_error_i      0.20}

  {stv_tag           victim_set_o       0.60}
  {stv_txs           victim_set_i       0.40}

  {stv_data_sched    ld_valid_i         0.50}
  {stv_data_sched    ld_row_i           0.50}
  {stv_data_sched    sdb_rd_grant_o     0.40}
  {stv_data_sched    sdb_wr_grant_o     0.40}
  {stv_data_fix      bank_valid_i       0.50}
  {stv_data_fix      row_i              0.50}
  {stv_data_fix      dirty_i            0.50}
  {stv_data_fix      code_o             0.50}
  {stv_data_fix      syndrome_nz_o      0.35}

  {stv_data_line_rd  banks_o            0.75}
  {stv_data_line_rd  row_o              0.75}
  {stv_data_line_wr  banks_o            0.75}
  {stv_data_line_wr  row_o              0.75}
  {stv_data_line_wr  codes_o            0.75}
  {stv_data_fix      wb_valid_o         0.75}
  {stv_data_fix      wb_bank_o          0.75}
  {stv_data_fix      wb_row_o           0.75}
  {stv_data_fix      wb_code_o          0.75}
  {stv_data_scrub    rd_valid_o         0.75}
  {stv_data_scrub    rd_bank_o          0.75}
  {stv_data_scrub    rd_row_o           0.75}
  {stv_data_sched    line_rd_banks_i    0.25}
  {stv_data_sched    line_rd_row_i      0.25}
  {stv_data_sched    line_wr_banks_i    0.25}
  {stv_data_sched    line_wr_row_i      0.25}
  {stv_data_sched    line_wr_code_i     0.25}
  {stv_data_sched    fix_valid_i        0.25}
  {stv_data_sched    fix_bank_i         0.25}
  {stv_data_sched    fix_row_i          0.25}
  {stv_data_sched    fix_code_i         0.25}
  {stv_data_sched    scrub_valid_i      0.25}
  {stv_data_sched    scrub_bank_i       0.25}
  {stv_data_sched    scrub_row_i        0.25}

  {stv_data_sched    line_rd_grant_o    0.25}
  {stv_data_sched    line_wr_grant_o    0.25}
  {stv_data_sched    fix_grant_o        0.25}
  {stv_data_sched    scrub_grant_o      0.25}
  {stv_data_sched    sdb_read_o         0.25}
  {stv_data_sched    sdb_read_bank_o    0.25}
  {stv_data_sched    bank_req_o         0.25}
  {stv_data_sched    bank_we_o          0.25}
  {stv_data_sched    bank_row_o         0.25}
  {stv_data_sched    bank_wdata_o       0.25}
  {stv_data_line_rd  grant_i            0.75}
  {stv_data_line_wr  grant_i            0.75}
  {stv_data_fix      wb_grant_i         0.75}
  {stv_data_scrub    rd_grant_i         0.75}
  {stv_ram_1rw       req_i              0.75}
  {stv_ram_1rw       we_i               0.75}
  {stv_ram_1rw       addr_i             0.75}
  {stv_ram_1rw       wdata_i            0.75}
  {stv_data_fix      bank_we_i          0.75}
  {stv_data_fix      bank_row_i         0.75}
  {stv_data_line_rd  bank_we_i          0.75}
  {stv_data_line_rd  bank_row_i         0.75}
  {stv_data_scrub    bank_we_i          0.75}
  {stv_data_scrub    bank_row_i         0.75}

  {stv_ram_1rw       rdata_o            0.75}
  {stv_data_fix      bank_rdata_i       0.25}
}

# -----------------------------------------------------------------------------
# Ports of a unit that stv_top connects to its own ports
# -----------------------------------------------------------------------------

proc stv_top_facing_ports {top_file instance} {
  set handle [open $top_file r]
  set text [read $handle]
  close $handle

  # Port names of stv_top, from its header
  set header_end [string first "\n);" $text]
  set top_ports {}
  foreach line [split [string range $text 0 $header_end] "\n"] {
    if {[regexp {^\s*(input|output)\s.*?(\w+)\s*,?\s*$} $line -> direction name]} {
      lappend top_ports $name
    }
  }

  # Connections of the instance block
  set facing {}
  set start [string first ") $instance (" $text]
  if {$start < 0} {
    return $facing
  }
  set block [string range $text $start [string first "\n  );" $text $start]]
  foreach {match port net} [regexp -all -inline {\.(\w+)\s*\(\s*(\w+)\s*\)} $block] {
    if {[lsearch -exact $top_ports $net] >= 0} {
      lappend facing $port
    }
  }
  return $facing
}

proc stv_apply_budgets {design top_file clk_period} {
  set instance [regsub {^stv_} $design u_]
  set facing [stv_top_facing_ports $top_file $instance]

  set unit_outputs {}
  foreach port [all_outputs] {
    set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
    if {[lsearch -exact $facing $name] < 0} {
      lappend unit_outputs $port
    }
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -max [expr {0.70 * $clk_period}] -clock core_clock $unit_outputs
  }

  foreach split $::stv_budget_splits {
    lassign $split split_design port fraction
    if {$split_design ne $design} {
      continue
    }
    set pins [get_ports -quiet $port]
    if {[llength $pins] == 0} {
      set pins [get_ports -quiet "${port}\[*\]"]
    }
    if {[llength $pins] == 0} {
      error "budgets.tcl: no port $port on $design"
    }
    if {[get_property [lindex $pins 0] direction] eq "input"} {
      set_input_delay -max [expr {$fraction * $clk_period}] -clock core_clock $pins
    } else {
      set_output_delay -max [expr {$fraction * $clk_period}] -clock core_clock $pins
    }
  }
}
