`ifndef SYNTHESIS
// Output rules of lip_phgen
module lip_phgen_chk
  import lip_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         fifo_push,
    input logic         fifo_in_ready,
    input logic   [5:0] occupancy,
    input logic   [5:0] fifo_count,
    input logic         chirp_valid,
    input logic         chirp_ready,
    input cplx_t        chirp_data,
    input logic         phasor_valid,
    input logic         phasor_ready,
    input cplx_t  [1:0] phasor_data,
    input logic         geo_start,
    input logic         geo_done,
    input logic         geo_running,
    input index_t       geo_bin,
    input logic   [1:0] bank_full,
    input logic   [1:0] geo_bank
);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("%m: pipeline beat found the output FIFO full");

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= occupancy)
  else $error("%m: FIFO holds %0d beats but only %0d entered", fifo_count, occupancy);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(chirp_valid && phasor_valid))
  else $error("%m: chirp and phasor valid together");

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) geo_start |-> !(|(bank_full & geo_bank)))
  else $error("%m: geometry started into a full bank");

  a_one_bin :
  assert property (@(posedge clk) disable iff (!rst_n) geo_start |-> !geo_running && !geo_done)
  else $error("%m: geometry started while a bin was running");

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) geo_done |-> geo_running)
  else $error("%m: geometry done without a running bin");

  a_bin_steady :
  assert property (@(posedge clk) disable iff (!rst_n) geo_running |-> $stable(geo_bin))
  else $error("%m: bin number changed while the engine ran");

  lip_handshake_chk #(
      .WIDTH(CPLX_W)
  ) u_chirp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(chirp_valid),
      .ready(chirp_ready),
      .data (chirp_data)
  );

  lip_handshake_chk #(
      .WIDTH(2 * CPLX_W)
  ) u_phasor_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(phasor_valid),
      .ready(phasor_ready),
      .data (phasor_data)
  );

endmodule

bind lip_phgen lip_phgen_chk u_phgen_chk (
    .clk          (clk),
    .rst_n        (unit_rst_n),
    .fifo_push    (valid_pipe[PIPE_LAT-2]),
    .fifo_in_ready(fifo_in_ready),
    .occupancy    (6'(occupancy)),
    .fifo_count   (6'(fifo_count)),
    .chirp_valid  (chirp.valid),
    .chirp_ready  (chirp.ready),
    .chirp_data   (chirp.data[0]),
    .phasor_valid (phasor.valid),
    .phasor_ready (phasor.ready),
    .phasor_data  (phasor.phasor),
    .geo_start    (geo_start),
    .geo_done     (geo_done),
    .geo_running  (geo_running),
    .geo_bin      (geo_bin_number),
    .bank_full    (bank_full),
    .geo_bank     (2'(1) << geo_bank)
);
`endif
