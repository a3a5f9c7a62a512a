`ifndef SYNTHESIS
// Seed hand-over between the CS geometry engine and the phase lanes
module lip_phgen_cs_chk
  import lip_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         push,
    input logic   [2:0] seed_in_ready,
    input logic         engine_start,
    input logic         engine_done,
    input logic         running,
    input logic         slot_full,
    input count_t       engine_bin,
    input count_t       bin_count
);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> &seed_in_ready)
  else $error("%m: seeds pushed into a full queue");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) engine_start |-> !running && !slot_full)
  else $error("%m: engine started while busy or holding seeds");

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) engine_done |-> running && !slot_full)
  else $error("%m: engine done without a run or over waiting seeds");

  a_bin_steady :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> $stable(engine_bin))
  else $error("%m: bin number changed while the engine ran");

  a_bins_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) engine_bin <= bin_count)
  else $error("%m: engine ran past the last bin");

endmodule

bind lip_phgen_cs lip_phgen_cs_chk u_seed_chk (
    .clk          (clk),
    .rst_n        (engine_rst_n),
    .push         (push),
    .seed_in_ready(seed_in_ready),
    .engine_start (engine_start),
    .engine_done  (engine_done),
    .running      (running),
    .slot_full    (slot_full),
    .engine_bin   (engine_bin),
    .bin_count    (bin_count)
);
`endif
