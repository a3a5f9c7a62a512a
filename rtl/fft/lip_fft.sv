// Streaming FFT of 256 to 2^LOG2_N points, one sample per cycle. A chain of
// single-path delay feedback stages feeds a natural-order buffer, and the whole
// pipeline advances on one registered enable per accepted sample. After the last
// line of a pass we feed zeros until that line has left, and a four-entry output
// FIFO takes what is in flight when out.ready drops.
module lip_fft
  import lip_pkg::*;
  import lip_fft_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
    input  fft_cfg_t         cfg,
    input  logic             flush,
    output logic             busy,
           lip_stream_if.snk in,
           lip_stream_if.src out
);

  localparam int POS_W = LOG2_N;
  localparam int WAIT_W = $clog2(total_latency(LOG2_N) + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RECORD_DEPTH = 4;

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DRAIN
  } state_t;

  typedef struct packed {
    logic eop;
    tag_t tag;
  } record_t;

  typedef struct packed {
    logic  eop;
    logic  last;
    tag_t  tag;
    cplx_t data;
  } beat_t;

  state_t state;
  state_t state_d;
  logic flush_q;
  logic clear;
  logic fire;
  logic drain_go;
  logic go;
  logic en;
  logic space_ok;
  logic ready_q;
  logic load;
  logic [POS_W-1:0] last_position;
  logic in_line_end;
  cplx_t sample;
  logic [OUT_COUNT_W-1:0] out_count;
  logic record_valid;

  assign clear = flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= flush;
  end

  // Input side
  assign fire = in.valid && ready_q;
  assign in.ready = ready_q;
  assign load = fire && (state == IDLE);
  assign in_line_end = in.last;

  always_ff @(posedge clk) begin
    if (!rst_n) last_position <= '0;
    else last_position <= POS_W'((1 << cfg.log2_n) - 1);
  end

  always_comb begin
    state_d = state;
    case (state)
      IDLE: if (fire) state_d = (in.eop && in_line_end) ? DRAIN : RUN;
      RUN: if (fire && in.eop && in_line_end) state_d = DRAIN;
      default: if (!record_valid) state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) state <= IDLE;
    else state <= state_d;
  end

  // Registered enable
  assign drain_go = (state == DRAIN) && space_ok && record_valid;
  assign go = fire || drain_go;

  // The FIFO must hold the beats of the tick under way, the tick being
  // granted and the tick granted next cycle, since out.ready is not looked at.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      en <= 1'b0;
      space_ok <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      en <= go;
      space_ok <= 32'(out_count) + 32'(en) + 32'(go) <= OUT_DEPTH - 1;
      ready_q <= !flush && (state_d != DRAIN) &&
          (32'(out_count) + 32'(en) + 32'(go) <= OUT_DEPTH - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (go) sample <= fire ? in.data[0] : '0;
  end

  // Line records
  record_t record_in;
  record_t record;
  logic record_pop;
  // Only the checker looks at these
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;
  logic record_ready;
  logic fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_in = '{eop: in.eop, tag: in.tag};

  lip_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (fire && in_line_end),
      .in_ready (record_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record),
      .count    (record_count)
  );

  // Stages
  cplx_t [LOG2_N:0] chain;

  assign chain[LOG2_N] = sample;

  for (genvar m = LOG2_N - 1; m >= 0; m--) begin : g_stage
    lip_fft_stage #(
        .LOG2_N(LOG2_N),
        .M     (m)
    ) u_stage (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush  (clear),
        .en     (en),
        .load   (load),
        .log2_n (cfg.log2_n),
        .inverse(cfg.inverse),
        .x      (chain[m+1]),
        .y      (chain[m])
    );
  end

  // Natural order
  cplx_t ordered;

  lip_fft_reorder #(
      .LOG2_N(LOG2_N)
  ) u_reorder (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (clear),
      .en     (en),
      .load   (load),
      .log2_n (cfg.log2_n),
      .inverse(cfg.inverse),
      .x      (chain[0]),
      .y      (ordered)
  );

  // Output framing
  logic [WAIT_W-1:0] out_wait;
  logic [WAIT_W-1:0] init_wait;
  logic [POS_W-1:0] out_position;
  logic out_line_end;
  logic emit;
  beat_t beat_in;
  beat_t beat;

  always_comb begin
    init_wait = '0;
    for (int n = LOG2_N_MIN; n <= LOG2_N; n++) begin
      if (int'(cfg.log2_n) == n) init_wait = WAIT_W'(total_latency(n));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_wait <= '0;
      out_position <= '0;
    end else if (load) begin
      out_wait <= init_wait;
      out_position <= '0;
    end else if (en) begin
      if (out_wait != '0) out_wait <= out_wait - WAIT_W'(1);
      if (emit) out_position <= out_line_end ? '0 : out_position + POS_W'(1);
    end
  end

  assign out_line_end = out_position == last_position;
  assign emit = en && (out_wait == '0) && record_valid;
  assign record_pop = emit && out_line_end;

  assign beat_in = '{
          eop: record.eop && out_line_end,
          last: out_line_end,
          tag: record.tag,
          data: ordered
      };

  lip_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (emit),
      .in_ready (fifo_ready),
      .in_data  (beat_in),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (beat),
      .count    (out_count)
  );

  assign out.data[0] = beat.data;
  assign out.tag = beat.tag;
  assign out.last = beat.last;
  assign out.eop = beat.eop;

  assign busy = (state != IDLE) || out.valid;

endmodule
