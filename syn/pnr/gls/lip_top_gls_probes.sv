// Checker counters that some top-level tests read by name, for the netlist

// The netlist has no checkers, so without these the testbench would not
// elaborate. They hold all ones and never count, so a test that relied on
// them would fail, and only tests that read none of them run on gates.
module lip_gls_seq_chk_probe;
  int unsigned update_before_start_hits = '1;
  int unsigned update_at_start_hits = '1;
  int unsigned update_after_start_hits = '1;
  int unsigned submit_at_end_hits = '1;
  int unsigned submit_full_at_end_hits = '1;
  int unsigned submit_last_free_at_end_hits = '1;
  int unsigned abort_at_end_hits = '1;
  int unsigned release_at_raw_end_hits = '1;
  longint unsigned update_stamp = '1;
  longint unsigned start_stamp = '1;
  longint unsigned submit_stamp = '1;
  longint unsigned end_stamp = '1;
  longint unsigned abort_stamp = '1;
  longint unsigned release_stamp = '1;
  longint unsigned raw_end_stamp = '1;
endmodule

// Load and copy strobes that the job-queue tests watch, held low
module lip_gls_seq_probe;
  logic load_req = 1'b0;
  logic load_grant = 1'b0;
  logic load_cancel = 1'b0;
  logic copy_grant = 1'b0;
  logic copy_last = 1'b0;
  lip_gls_seq_chk_probe u_seq_chk ();
endmodule

module lip_gls_ingest_chk_probe;
  localparam int SPAN = 2;
  int unsigned header_at_rise[2*SPAN+1] = '{default: '1};
  int unsigned header_at_fall[2*SPAN+1] = '{default: '1};
endmodule

module lip_gls_ingest_chan_probe;
  lip_gls_ingest_chk_probe u_chk ();
endmodule

module lip_gls_ingest_probe;
  lip_gls_ingest_chan_probe u_chan0 ();
  lip_gls_ingest_chan_probe u_chan1 ();
endmodule

module lip_gls_axi_chk_probe;
  int unsigned ingest_meets_pass = '1;
  int unsigned ingest_meets_pass_read_error = '1;
  int unsigned pass_taken_over_ingest = '1;
endmodule

module lip_gls_axi_probe;
  lip_gls_axi_chk_probe u_axi_chk ();
endmodule

bind lip_top lip_gls_seq_probe u_seq ();
bind lip_top lip_gls_ingest_probe u_ingest ();
bind lip_top lip_gls_axi_probe u_axi ();

// lip_out stays at RTL on gates, but without its checkers. The netlist writer
// names its modules by instance, so the probe is bound by that name.
module lip_gls_out_power_chk_probe;
  int unsigned sample_at_flush = '1;
endmodule

bind \lip_out_power_range$lip_top.u_out.u_power.u_range  lip_gls_out_power_chk_probe u_power_chk ();
