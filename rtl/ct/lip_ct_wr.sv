// Corner-turn writer for passes A, B, C, S1 and S2. Finished blocks wait as W
// beats in a small FIFO, and an AW goes out only for a block whose beats are
// all there, so the W beats owed to issued AWs can always be sent, also after
// a stop. Pass A and S2 blocks come from the write-combining buffer, S1 beats
// from its transposing mode, and passes B and C pair up stream beats in the
// order they arrive.
module lip_ct_wr
  import lip_pkg::*;
#(
    parameter bit CS = 1'b0,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic go,
    input logic stop,
    input pass_t pass,
    input log2n_t log2_nr,
    input log2n_t log2_np,
    input logic [LOG2_N-1:0] cell_pairs,
    input addr_t work_base,
    input addr_t aux_base,

    output logic active,
    output logic [8:0] writes_in_flight,

    lip_wr_if.src wr,
    lip_stream_if.snk wr_in
);

  localparam int W_DEPTH = 8;
  localparam int LEVEL_W = $clog2(W_DEPTH + 1);
  localparam int BLOCK_W = 2 * LOG2_N;
  localparam int BLOCK_BYTES = 64;

  typedef struct packed {
    logic  last;
    beat_t data;
  } w_rec_t;

  logic running;
  logic stopping;
  pass_t pass_q;
  logic pass_a;
  logic wcb_pass;
  logic single_beat;

  // Block gathering
  logic [LEVEL_W-1:0] level;
  logic gather_phase;
  logic gather_last;
  logic [2*CPLX_W-1:0] gather_low;
  logic [BLOCK_W+1:0] beats_left;
  logic gather_ready;
  logic gather_fire;
  logic gather_push;

  logic wcb_in_ready;
  logic wcb_take;
  logic wcb_valid;
  beat_t wcb_data;
  logic wcb_last;
  logic wcb_active;

  logic push;
  w_rec_t push_rec;
  logic fifo_valid;
  logic fifo_pop;
  w_rec_t fifo_head;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic [LEVEL_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Addresses and responses
  logic [BLOCK_W-1:0] blocks_ready;
  logic [BLOCK_W-1:0] blocks_left;
  logic [LOG2_N-1:0] cell_pair;
  logic [LOG2_N-1:0] inner_last;
  addr_t row_step;
  addr_t addr;
  addr_t row_addr;
  addr_t stride;
  logic aw_load;
  logic aw_fire;
  logic [3:0] w_owed;
  logic discard;

  // Pass A and S2 use the buffer in its line mode, S1 in its transposing mode
  assign pass_a = pass_q inside {PASS_A, PASS_S2};
  assign wcb_pass = pass_a || single_beat;

  // Pass control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      stopping <= 1'b0;
      pass_q   <= PASS_NONE;
      single_beat <= 1'b0;
    end else if (go) begin
      pass_q   <= pass;
      stopping <= 1'b0;
      single_beat <= CS && pass == PASS_S1;
      running  <= pass inside {PASS_A, PASS_B, PASS_C, PASS_S1, PASS_S2};
    end else if (running) begin
      if (stop) stopping <= 1'b1;
      if (!wr.aw_valid && w_owed == '0 && writes_in_flight == '0 && !wcb_active &&
          (stopping ? !fifo_valid : blocks_left == '0)) begin
        running  <= 1'b0;
        stopping <= 1'b0;
      end
    end
  end

  assign active = running;

  // Passes B and C, two stream beats to one W beat
  assign gather_ready = running && !wcb_pass &&
      (stopping || (beats_left != '0 && (!gather_phase || level < LEVEL_W'(W_DEPTH))));
  assign gather_fire = wr_in.valid && gather_ready && !stopping;
  assign gather_push = gather_fire && gather_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_phase <= 1'b0;
      gather_last  <= 1'b0;
      beats_left   <= '0;
    end else if (go) begin
      gather_phase <= 1'b0;
      gather_last  <= 1'b0;
      beats_left   <= (BLOCK_W + 2)'(cell_pairs) << log2_np;
    end else if (gather_fire) begin
      gather_phase <= !gather_phase;
      if (gather_phase) gather_last <= !gather_last;
      beats_left <= beats_left - (BLOCK_W + 2)'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (gather_fire && !gather_phase) gather_low <= wr_in.data;
  end

  lip_ct_wcb #(
      .LOG2_N(LOG2_N)
  ) u_wcb (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go && pass inside {PASS_A, PASS_S1, PASS_S2}),
      .transpose  (CS && pass == PASS_S1),
      .stop       (stop),
      .log2_nr    (log2_nr),
      .log2_np    (log2_np),
      .cell_pairs (cell_pairs),
      .in_valid   (wr_in.valid && wcb_pass),
      .in_ready   (wcb_in_ready),
      .in_data    (wr_in.data),
      .block_space(level <= LEVEL_W'(W_DEPTH - 2)),
      .block_take (wcb_take),
      .beat_valid (wcb_valid),
      .beat_data  (wcb_data),
      .beat_last  (wcb_last),
      .active     (wcb_active)
  );

  assign wr_in.ready = wcb_pass ? wcb_in_ready : gather_ready;

  // W beat FIFO, with room reserved for the WCB reads in flight
  assign push = !stopping && (wcb_pass ? wcb_valid : gather_push);
  assign push_rec = wcb_pass ?
      '{last: wcb_last, data: wcb_data}
      : '{last: gather_last, data: {wr_in.data, gather_low}};

  lip_fifo #(
      .WIDTH($bits(w_rec_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_rec),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else if (go) begin
      level <= '0;
    end else begin
      level <= level + (wcb_take ? (single_beat ? LEVEL_W'(1) : LEVEL_W'(2)) : '0) +
          LEVEL_W'(gather_push) - LEVEL_W'(fifo_pop);
    end
  end

  // AW for every complete block, in block order
  assign aw_load = running && !stopping && !stop && (!wr.aw_valid || wr.aw_ready) &&
      (blocks_ready != '0) && (blocks_left != '0) && !writes_in_flight[8];
  assign aw_fire = wr.aw_valid && wr.aw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid  <= 1'b0;
      blocks_ready <= '0;
      blocks_left  <= '0;
    end else begin
      if (aw_fire) wr.aw_valid <= 1'b0;
      if (aw_load) begin
        wr.aw_valid <= 1'b1;
        wr.aw_addr  <= addr;
      end

      if (go) begin
        blocks_ready <= '0;
        cell_pair <= '0;
        if (pass == PASS_S1) begin
          // Auxiliary beats (q, k), bin k inner
          blocks_left <= BLOCK_W'(1) << (5'(log2_nr) + 5'(log2_np) - 5'd2);
          addr <= aux_base;
          row_addr <= aux_base;
          stride <= addr_t'(8) << log2_nr;
          row_step <= addr_t'(BEAT_BYTES);
          inner_last <= LOG2_N'(((LOG2_N + 1)'(1) << log2_np) - (LOG2_N + 1)'(1));
        end else begin
          blocks_left <= BLOCK_W'(cell_pairs) << (log2_np - log2n_t'(2));
          addr <= work_base;
          row_addr <= work_base;
          stride <= addr_t'(BLOCK_BYTES) << (log2_np - log2n_t'(2));
          row_step <= addr_t'(BLOCK_BYTES);
          inner_last <= cell_pairs - LOG2_N'(1);
        end
      end else begin
        blocks_ready <= blocks_ready + BLOCK_W'(push && push_rec.last) - BLOCK_W'(aw_load);
        if (aw_load) begin
          blocks_left <= blocks_left - BLOCK_W'(1);
          if (pass_q == PASS_B) begin
            addr <= addr + addr_t'(BLOCK_BYTES);
          end else if (cell_pair == inner_last) begin
            cell_pair <= '0;
            row_addr <= row_addr + row_step;
            addr <= row_addr + row_step;
          end else begin
            cell_pair <= cell_pair + LOG2_N'(1);
            addr <= addr + stride;
          end
        end
        if (stop) blocks_left <= '0;
      end
    end
  end

  assign wr.aw_len = single_beat ? axi_len_t'(0) : axi_len_t'(1);

  // W beats, sent only for AWs already accepted
  assign discard = stopping && !wr.aw_valid && (w_owed == '0);
  assign wr.w_valid = fifo_valid && (w_owed != '0);
  assign wr.w_data = fifo_head.data;
  assign wr.w_last = fifo_head.last;
  assign wr.w_strb = '1;
  assign fifo_pop = fifo_valid && (((w_owed != '0) && wr.w_ready) || discard);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed <= '0;
      writes_in_flight <= '0;
    end else begin
      w_owed <= w_owed + (aw_fire ? (single_beat ? 4'd1 : 4'd2) : 4'd0) -
          4'(wr.w_valid && wr.w_ready);
      if (aw_fire != wr.b_valid) begin
        writes_in_flight <= aw_fire ? writes_in_flight + 9'd1 : writes_in_flight - 9'd1;
      end
    end
  end

endmodule
