`ifndef SYNTHESIS
// Seed hand-over between the CS geometry engines and the phase lanes
module lip_phgen_cs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic [2:0] seed_in_ready,
    input logic [2:0] engine_start,
    input logic [2:0] running,
    input logic [2:0] slot_full
);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> &seed_in_ready)
  else $error("%m: seeds pushed into a full queue");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      |engine_start |-> !(|(engine_start & (running | slot_full))))
  else $error("%m: engine started while busy or holding seeds");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_start))
  else $error("%m: two engines started in one cycle");

endmodule

bind lip_phgen_cs lip_phgen_cs_chk u_seed_chk (
    .clk          (clk),
    .rst_n        (engine_rst_n),
    .push         (push),
    .seed_in_ready(seed_in_ready),
    .engine_start (engine_start),
    .running      (running),
    .slot_full    (slot_full)
);
`endif
