// Memory writer of one channel in the CS build. Every block beat is its own
// single-beat burst, and W beats are queued as their AW is accepted, so they
// follow AW order. Once the last block beat of a group is answered, the
// group's status records go out as one strobed beat, ahead of block beats.
// The last finished count follows the status responses in group order.
module lip_ingest_cs_wr
  import lip_pkg::*;
  import lip_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        beat_valid,
    output logic        beat_ready,
    input  block_beat_t beat,

    input  logic          record_in_valid,
    output logic          record_in_ready,
    input  group_record_t record_in,

    lip_wr_if.src wr,

    output logic        done_valid,
    output logic [31:0] done_count,
    output logic [31:0] write_errors,
    output logic        evt_write_error
);

  localparam int TRACK_DEPTH = 64;
  localparam int TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int W_DEPTH = 4;
  localparam int RECORD_DEPTH = 4;
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);

  // One entry per issued AW, answered in order
  typedef struct packed {
    logic status;
    logic group_last;
    logic [31:0] count;
  } track_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
  } w_beat_t;

  // Group records
  logic record_valid;
  logic record_ready;
  group_record_t record;
  track_t track_in;

  // AW register
  logic aw_status;
  logic aw_group_last;
  logic [31:0] aw_count;
  w_beat_t aw_beat;
  logic aw_free;
  logic aw_fire;
  logic load_status;
  logic load_block;
  logic room;
  w_beat_t status_beat;
  logic record_empty;

  // Queues and tracking. Room is checked before each AW, so the input
  // readies and the tracker's valid are only for the checkers.
  // verilator lint_off UNUSEDSIGNAL
  logic w_in_ready;
  logic track_out_valid;
  logic track_in_ready;
  logic done_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [W_COUNT_W-1:0] w_count;
  w_beat_t w_head;
  track_t track_out;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic done_push;
  logic done_head_valid;
  logic done_head_error;
  logic [TRACK_COUNT_W-1:0] done_fifo_count;
  logic group_error;
  logic response_error;
  logic [TRACK_COUNT_W-1:0] status_in_flight;
  logic status_issue;
  logic status_answer;
  logic empty_done;

  lip_fifo #(
      .WIDTH($bits(group_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_in_valid),
      .in_ready(record_in_ready),
      .in_data(record_in),
      .out_valid(record_valid),
      .out_ready(record_ready),
      .out_data(record),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // An AW is loaded only while the tracker, the finished-group queue and the
  // W queue have room for it, so B and W are always taken
  assign aw_free = !wr.aw_valid || wr.aw_ready;
  assign room = (track_count + done_fifo_count + TRACK_COUNT_W'(wr.aw_valid))
      < TRACK_COUNT_W'(TRACK_DEPTH) && (w_count + W_COUNT_W'(wr.aw_valid)) < W_COUNT_W'(W_DEPTH);
  assign record_empty = record.written == '0;
  assign load_status = aw_free && room && record_valid && !record_empty && done_head_valid;
  assign load_block = aw_free && room && !load_status && beat_valid;
  assign empty_done = record_valid && record_empty && status_in_flight == '0;

  assign beat_ready = load_block;
  assign record_ready = load_status || empty_done;

  // Status beat of the record at the head
  always_comb begin
    status_beat = '0;
    for (int b = 0; b < LANES; b++) begin
      if (record.written[b]) begin
        status_beat.data[64*b+:32] = record.base + 32'(b);
        status_beat.data[64*b+32+:32] = 32'(record.flags[b]);
        status_beat.data[64*b+32+SLOT_FLAG_WRITE_ERROR] = record.flags[b][SLOT_FLAG_WRITE_ERROR]
            || done_head_error;
        status_beat.strb[LANE_BYTES*b+:LANE_BYTES] = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid <= 1'b0;
    end else if (aw_free) begin
      wr.aw_valid <= load_status || load_block;
    end
  end

  always_ff @(posedge clk) begin
    if (load_status) begin
      wr.aw_addr <= record.status_addr;
      aw_status <= 1'b1;
      aw_group_last <= 1'b0;
      aw_count <= record.last_count;
      aw_beat <= status_beat;
    end else if (load_block) begin
      wr.aw_addr <= beat.addr;
      aw_status <= 1'b0;
      aw_group_last <= beat.group_last;
      aw_count <= '0;
      aw_beat <= '{data: beat.data, strb: beat.strb};
    end
  end

  assign wr.aw_len = '0;
  assign aw_fire   = wr.aw_valid && wr.aw_ready;

  // W beats in AW order
  lip_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(w_in_ready),
      .in_data(aw_beat),
      .out_valid(wr.w_valid),
      .out_ready(wr.w_ready),
      .out_data(w_head),
      .count(w_count)
  );

  assign wr.w_data = w_head.data;
  assign wr.w_strb = w_head.strb;
  assign wr.w_last = 1'b1;

  // Responses
  lip_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(track_in_ready),
      .in_data(track_in),
      .out_valid(track_out_valid),
      .out_ready(wr.b_valid),
      .out_data(track_out),
      .count(track_count)
  );

  assign track_in = '{status: aw_status, group_last: aw_group_last, count: aw_count};
  assign response_error = wr.b_resp[1];
  assign done_push = wr.b_valid && !track_out.status && track_out.group_last;

  lip_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK_DEPTH)
  ) u_group_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_ready),
      .in_data(group_error || response_error),
      .out_valid(done_head_valid),
      .out_ready(load_status),
      .out_data(done_head_error),
      .count(done_fifo_count)
  );

  assign status_issue  = load_status;
  assign status_answer = wr.b_valid && track_out.status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_error <= 1'b0;
      status_in_flight <= '0;
      done_valid <= 1'b0;
      done_count <= '0;
      write_errors <= '0;
      evt_write_error <= 1'b0;
    end else begin
      evt_write_error <= wr.b_valid && response_error;
      if (wr.b_valid && response_error) write_errors <= write_errors + 32'd1;
      if (wr.b_valid && !track_out.status)
        group_error <= !track_out.group_last && (group_error || response_error);

      if (status_issue != status_answer) begin
        status_in_flight <= status_issue ? status_in_flight + TRACK_COUNT_W'(1)
                                         : status_in_flight - TRACK_COUNT_W'(1);
      end

      if (status_answer) begin
        done_valid <= 1'b1;
        done_count <= track_out.count;
      end else if (empty_done) begin
        done_valid <= 1'b1;
        done_count <= record.last_count;
      end
    end
  end

endmodule
