// Corner-turn emitter. Beats leave the return buffer in read order, are split
// into stream samples for the pass and go out on rd_out through a small FIFO.
// Each sample is launched only when the FIFO has room for it, so the pipeline
// itself never stalls. In passes A and S1 the slot status beats come first
// and are checked here, and raw samples are converted and tapped for lip_dce.
// An S1 line starts at pulse P0 mod 4 of its first beat.
module lip_ct_emit
  import lip_pkg::*;
#(
    parameter bit CS = 1'b0,
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int RBUF_LOG2 = 8
) (
    input logic clk,
    input logic rst_n,

    input logic go,
    input logic stop,
    input pass_t pass,
    input log2n_t log2_nr,
    input log2n_t log2_np,
    input logic [LOG2_N:0] chirp_len,
    input logic replica,
    input logic [LOG2_N-1:0] cell_pairs,
    input logic [31:0] p0,

    input logic reads_idle,
    input logic [RBUF_LOG2:0] stored,
    output logic pop,
    input beat_t pop_data,

    output logic active,
    output logic slot_bad,

    lip_stream_if.src rd_out,
    lip_raw_if.src    raw
);

  localparam int BEAT_DEPTH = 4;
  localparam int OUT_DEPTH = 8;
  localparam int LINE_W = LOG2_N + 2;
  localparam int LANES_W = 2 * CPLX_W;
  localparam int OUT_W = LANES_W + 64 + 2 + TAG_W;
  localparam int PIPE = I2F_LAT + 1;

  typedef enum logic [1:0] {
    ELEM_WORD,
    ELEM_CPLX,
    ELEM_PAIR,
    ELEM_RAW_PAIR
  } elem_t;

  typedef struct packed {
    logic [LANES_W-1:0] lanes;
    logic [63:0] raw;
    logic last;
    logic eop;
    tag_t tag;
  } elem_rec_t;

  logic running;
  logic stopping;
  pass_t pass_q;
  elem_t elem_kind;
  logic [2:0] sub_last;
  logic [2:0] sub_first;
  logic raw_pass;
  logic [LINE_W-1:0] line_last;
  logic [LOG2_N:0] lines_last;

  logic [2:0] sub;
  logic [LINE_W-1:0] elem;
  logic [LOG2_N:0] line;
  logic elems_done;

  logic [LOG2_N:0] status_left;
  logic status_first;
  logic [29:0] expect_high;
  logic [LOG2_N:0] bad_pending;
  logic [2:0] bad_count;

  logic [2:0] beat_level;
  logic [RAM_RD_LAT-1:0] fetch_pipe;
  logic [3:0] out_level;

  // FIFO ready and count outputs are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_in_ready;
  logic [2:0] head_count;
  logic out_in_ready;
  logic [3:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic head_valid;
  beat_t head;
  logic head_pop;

  logic status_beat;
  logic emit;
  logic check;
  logic discard;
  logic elem_last;
  logic elem_eop;
  elem_rec_t elem_rec;

  logic [PIPE-1:0] pipe_valid;
  elem_rec_t pipe[PIPE];
  cplx_t converted;
  cplx_t converted_odd;
  elem_rec_t pipe_out;
  logic pipe_push;
  logic pipe_drop;

  logic out_valid;
  logic out_pop;
  elem_rec_t out_head;

  logic [LOG2_N:0] n_r;
  logic [LOG2_N:0] n_p;

  assign n_r = (LOG2_N + 1)'(1) << log2_nr;
  assign n_p = (LOG2_N + 1)'(1) << log2_np;

  // Pass setup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      stopping <= 1'b0;
      pass_q   <= PASS_NONE;
      raw_pass <= 1'b0;
    end else begin
      if (go) begin
        pass_q <= pass;
        stopping <= 1'b0;
        running <= 1'b1;
        sub_last <= 3'd7;
        sub_first <= '0;
        raw_pass <= pass inside {PASS_A, PASS_S1};
        elem_kind <= ELEM_WORD;
        lines_last <= '0;
        unique case (pass)
          PASS_R: begin
            line_last <= LINE_W'(chirp_len) - LINE_W'(1);
            if (replica) begin
              sub_last  <= 3'd3;
              elem_kind <= ELEM_CPLX;
            end
          end
          PASS_W:  line_last <= LINE_W'(n_p) - LINE_W'(1);
          PASS_A: begin
            line_last  <= LINE_W'(n_r) - LINE_W'(1);
            lines_last <= n_p - (LOG2_N + 1)'(1);
          end
          PASS_B, PASS_D: begin
            line_last  <= LINE_W'(n_p) - LINE_W'(1);
            lines_last <= (LOG2_N + 1)'(cell_pairs) - (LOG2_N + 1)'(1);
            sub_last   <= 3'd1;
            elem_kind  <= ELEM_PAIR;
          end
          PASS_T: begin
            line_last  <= LINE_W'(n_r) - LINE_W'(1);
            lines_last <= (LOG2_N + 1)'(1);
          end
          PASS_S1: begin
            line_last  <= LINE_W'(n_p) - LINE_W'(1);
            lines_last <= (LOG2_N + 1)'(cell_pairs) - (LOG2_N + 1)'(1);
            sub_last   <= 3'd3;
            sub_first  <= 3'(p0[1:0]);
            elem_kind  <= ELEM_RAW_PAIR;
          end
          PASS_S2: begin
            line_last  <= LINE_W'(n_r) - LINE_W'(1);
            lines_last <= n_p - (LOG2_N + 1)'(1);
            sub_last   <= 3'd3;
            elem_kind  <= ELEM_CPLX;
          end
          PASS_C: begin
            line_last  <= (LINE_W'(cell_pairs) << 2) - LINE_W'(1);
            lines_last <= (n_p >> 2) - (LOG2_N + 1)'(1);
            sub_last   <= 3'd1;
            elem_kind  <= ELEM_PAIR;
          end
          default: running <= 1'b0;
        endcase
      end else if (running && stop) begin
        stopping <= 1'b1;
      end else if (running && !stopping && emit && elem_last && pass_q == PASS_T) begin
        // Second table of pass T
        line_last <= LINE_W'(n_p) - LINE_W'(1);
      end else if (running && stopping) begin
        if (reads_idle && stored == '0 && beat_level == '0 && out_level == '0) begin
          running  <= 1'b0;
          stopping <= 1'b0;
        end
      end else if (running) begin
        if (elems_done && status_left == '0 && bad_pending == '0 && out_level == '0 &&
            beat_level == '0 && reads_idle) begin
          running <= 1'b0;
        end
      end
    end
  end

  assign active = running;

  // Fetch from the return buffer
  assign pop = running && (stored != '0) && (beat_level < 3'(BEAT_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pipe <= '0;
      beat_level <= '0;
    end else begin
      fetch_pipe <= {fetch_pipe[RAM_RD_LAT-2:0], pop};
      beat_level <= beat_level + 3'(pop) - 3'(head_pop);
    end
  end

  lip_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_pipe[RAM_RD_LAT-1]),
      .in_ready (beat_in_ready),
      .in_data  (pop_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (head_count)
  );

  // Split beats into samples
  assign status_beat = status_left != '0;
  assign emit = running && !stopping && !stop && head_valid && !status_beat && !elems_done &&
      (out_level < 4'(OUT_DEPTH));
  assign check = running && !stopping && !stop && head_valid && status_beat;
  assign discard = (stopping || stop) && head_valid;
  assign elem_last = elem == line_last;
  assign elem_eop = elem_last && (line == lines_last);
  assign head_pop = check || discard || (emit && (sub == sub_last || elem_last));

  always_comb begin
    elem_rec = '0;
    elem_rec.last = elem_last;
    elem_rec.eop = elem_eop;
    elem_rec.raw = 64'(head[32*sub+:32]);
    unique case (elem_kind)
      ELEM_CPLX: elem_rec.lanes = LANES_W'(head[64*sub[1:0]+:64]);
      ELEM_RAW_PAIR: elem_rec.raw = head[64*sub[1:0]+:64];
      ELEM_PAIR: elem_rec.lanes = head[128*sub[0]+:128];
      default:   elem_rec.lanes = LANES_W'(head[32*sub+:32]);
    endcase
    unique case (pass_q)
      PASS_A, PASS_B, PASS_D, PASS_T, PASS_S1, PASS_S2: elem_rec.tag = TAG_W'(line);
      PASS_C: elem_rec.tag = TAG_W'({line, elem[1:0]});
      default: elem_rec.tag = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub <= '0;
      elem <= '0;
      line <= '0;
      elems_done <= 1'b0;
    end else if (go) begin
      sub <= (pass == PASS_S1) ? 3'(p0[1:0]) : '0;
      elem <= '0;
      line <= '0;
      elems_done <= 1'b0;
    end else if (emit) begin
      if (elem_last) sub <= sub_first;
      else sub <= (sub == sub_last) ? '0 : sub + 3'd1;
      elem <= elem_last ? '0 : elem + LINE_W'(1);
      if (elem_last) line <= line + (LOG2_N + 1)'(1);
      if (elem_eop) elems_done <= 1'b1;
    end
  end

  // Slot status check, four slots per beat
  always_comb begin
    logic [ 1:0] low;
    logic [ 1:0] high;
    logic [31:0] count;
    logic [ 3:0] flags;
    low = status_first ? p0[1:0] : 2'd0;
    high = (status_left == (LOG2_N + 1)'(1)) ? p0[1:0] - 2'd1 : 2'd3;
    bad_count = '0;
    for (int e = 0; e < 4; e++) begin
      count = head[64*e+:32];
      flags = head[64*e+32+:4];
      if (2'(e) >= low && 2'(e) <= high && (count != {expect_high, 2'(e)} || flags != '0)) begin
        bad_count = bad_count + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_pending  <= '0;
      status_left  <= '0;
      status_first <= 1'b1;
    end else if (go) begin
      bad_pending  <= '0;
      status_left  <= (pass inside {PASS_A, PASS_S1}) ?
          (n_p >> 2) + (LOG2_N + 1)'(p0[1:0] != 2'd0) : '0;
      status_first <= 1'b1;
      expect_high  <= p0[31:2];
    end else if (stop || stopping) begin
      bad_pending <= '0;
      status_left <= '0;
    end else begin
      bad_pending <= bad_pending + (check ? (LOG2_N + 1)'(bad_count) : '0) -
          (LOG2_N + 1)'(bad_pending != '0);
      if (check) begin
        status_left  <= status_left - (LOG2_N + 1)'(1);
        status_first <= 1'b0;
        expect_high  <= expect_high + 30'd1;
      end
    end
  end

  assign slot_bad = bad_pending != '0;

  // Conversion pipeline, the same depth for every pass. The selected sample is
  // registered before lip_i2f to keep the beat select out of its first stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PIPE-2:0], emit};
    end
  end

  always_ff @(posedge clk) begin
    pipe[0] <= elem_rec;
    for (int i = 1; i < PIPE; i++) pipe[i] <= pipe[i-1];
  end

  lip_i2f u_i2f (
      .clk(clk),
      .en (1'b1),
      .raw(pipe[0].raw[31:0]),
      .y  (converted)
  );

  // Second lane of S1, cell 2cp+1
  lip_i2f u_i2f_odd (
      .clk(clk),
      .en (1'b1),
      .raw(pipe[0].raw[63:32]),
      .y  (converted_odd)
  );

  always_comb begin
    pipe_out = pipe[PIPE-1];
    if (pass_q == PASS_A) pipe_out.lanes = LANES_W'(converted);
    if (CS && pass_q == PASS_S1) pipe_out.lanes = {converted_odd, converted};
  end

  assign pipe_push = pipe_valid[PIPE-1] && !stopping;
  assign pipe_drop = pipe_valid[PIPE-1] && stopping;

  // Output FIFO, popped freely while stopping
  lip_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_push),
      .in_ready (out_in_ready),
      .in_data  (pipe_out),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  assign out_pop = out_valid && (stopping || rd_out.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_level <= '0;
    end else begin
      out_level <= out_level + 4'(emit) - 4'(out_pop) - 4'(pipe_drop);
    end
  end

  assign rd_out.valid = out_valid && !stopping;
  assign rd_out.data  = out_head.lanes;
  assign rd_out.last  = out_head.last;
  assign rd_out.eop   = out_head.eop;
  assign rd_out.tag   = out_head.tag;

  // Raw tap, one cycle after the sample is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw.valid <= 1'b0;
    end else begin
      raw.valid <= rd_out.valid && rd_out.ready && raw_pass;
    end
  end

  always_ff @(posedge clk) begin
    raw.data <= out_head.raw[31:0];
    raw.data_odd <= CS ? out_head.raw[63:32] : '0;
    raw.last <= out_head.last;
    raw.eop  <= out_head.eop;
  end

endmodule
