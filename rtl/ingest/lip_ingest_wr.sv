// Memory writer of one channel. A burst is issued only when all its beats
// are buffered, so the W channel is never held by a slow digitizer. Write
// responses come back in order, and once a slot's last burst is answered its
// status word is written. The last finished count follows the status word
// responses and the dropped pulses, in pulse order.
module lip_ingest_wr
  import lip_pkg::*;
  import lip_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   beat_valid,
    output logic   beat_ready,
    input  beat_t  beat_data,
    input  logic   burst_valid,
    output logic   burst_ready,
    input  burst_t burst,

    input  logic    record_valid,
    output logic    record_ready,
    input  record_t record,

    lip_wr_if.src wr,

    output logic        done_valid,
    output logic [31:0] done_count,
    output logic [31:0] write_errors,
    output logic        evt_write_error
);

  localparam int BEAT_DEPTH = 2 * MAX_BURST;
  localparam int BURST_DEPTH = 16;
  localparam int RECORD_DEPTH = 8;
  localparam int TRACK_DEPTH = 16;
  localparam int TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_DATA_ADDR,
    WRITE_DATA,
    WRITE_STATUS_ADDR,
    WRITE_STATUS_DATA
  } write_state_t;

  // One entry per issued AW, answered in order
  typedef struct packed {
    logic status;
    logic slot_last;
    logic [31:0] count;
  } track_t;

  write_state_t state;
  axi_len_t beats_left;
  logic [TRACK_COUNT_W-1:0] status_in_flight;
  logic slot_error;

  logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic beat_out_valid;
  logic beat_out_ready;
  beat_t beat_out;
  logic burst_out_valid;
  logic burst_out_ready;
  burst_t burst_out;
  logic record_out_valid;
  logic record_out_ready;
  record_t record_out;
  logic track_push;
  logic track_out_valid;
  track_t track_in;
  track_t track_out;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic slot_done_push;
  logic slot_done_valid;
  logic slot_done_error;
  logic [TRACK_COUNT_W-1:0] slot_done_count;
  logic track_room;
  logic response_error;
  logic status_go;
  logic status_issue;
  logic status_answer;
  logic drop_done;
  logic [1:0] status_lane;
  flags_t status_flags;
  logic track_ready;
  logic slot_done_ready;

  // Buffers
  lip_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_ready(beat_ready),
      .in_data(beat_data),
      .out_valid(beat_out_valid),
      .out_ready(beat_out_ready),
      .out_data(beat_out),
      .count(beat_count)
  );

  lip_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(burst_valid),
      .in_ready(burst_ready),
      .in_data(burst),
      .out_valid(burst_out_valid),
      .out_ready(burst_out_ready),
      .out_data(burst_out),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  lip_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_valid),
      .in_ready(record_ready),
      .in_data(record),
      .out_valid(record_out_valid),
      .out_ready(record_out_ready),
      .out_data(record_out),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Response tracking. An AW is issued only while the tracker and the
  // finished-slot queue together have room for it, so a B is always taken.
  assign track_room = (track_count + slot_done_count) < TRACK_COUNT_W'(TRACK_DEPTH);

  lip_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(track_push),
      .in_ready(track_ready),
      .in_data(track_in),
      .out_valid(track_out_valid),
      .out_ready(wr.b_valid),
      .out_data(track_out),
      .count(track_count)
  );

  lip_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK_DEPTH)
  ) u_slot_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(slot_done_push),
      .in_ready(slot_done_ready),
      .in_data(slot_error || response_error),
      .out_valid(slot_done_valid),
      .out_ready(state == WRITE_STATUS_DATA && wr.w_ready),
      .out_data(slot_done_error),
      .count(slot_done_count)
  );

  // Write sequencing
  assign status_go = record_out_valid && !record_out.dropped && slot_done_valid && track_room;
  assign drop_done = record_out_valid && record_out.dropped && status_in_flight == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WRITE_IDLE;
      beats_left <= '0;
    end else begin
      case (state)
        WRITE_IDLE: begin
          if (status_go) state <= WRITE_STATUS_ADDR;
          else if (burst_out_valid && track_room) state <= WRITE_DATA_ADDR;
        end
        WRITE_DATA_ADDR: begin
          if (wr.aw_ready) begin
            state <= WRITE_DATA;
            beats_left <= burst_out.len;
          end
        end
        WRITE_DATA: begin
          if (beat_out_valid && wr.w_ready) begin
            beats_left <= beats_left - axi_len_t'(1);
            if (beats_left == '0) state <= WRITE_IDLE;
          end
        end
        WRITE_STATUS_ADDR: begin
          if (wr.aw_ready) state <= WRITE_STATUS_DATA;
        end
        default: begin
          if (wr.w_ready) state <= WRITE_IDLE;
        end
      endcase
    end
  end

  // Address channel
  assign wr.aw_valid = (state == WRITE_DATA_ADDR) || (state == WRITE_STATUS_ADDR);
  assign wr.aw_addr = (state == WRITE_STATUS_ADDR) ? {record_out.status_addr[AXI_ADDR_W-1:5], 5'b0}
                                                   : burst_out.addr;
  assign wr.aw_len = (state == WRITE_STATUS_ADDR) ? '0 : burst_out.len;
  assign burst_out_ready = (state == WRITE_DATA_ADDR) && wr.aw_ready;

  // Data channel. The status word pair lands in one 8-byte lane.
  assign status_lane = record_out.status_addr[4:3];

  always_comb begin
    status_flags = record_out.flags;
    status_flags[SLOT_FLAG_WRITE_ERROR] = status_flags[SLOT_FLAG_WRITE_ERROR] || slot_done_error;
  end

  always_comb begin
    wr.w_valid = 1'b0;
    wr.w_data  = beat_out;
    wr.w_strb  = '1;
    wr.w_last  = beats_left == '0;
    if (state == WRITE_DATA) begin
      wr.w_valid = beat_out_valid;
    end else if (state == WRITE_STATUS_DATA) begin
      wr.w_valid = 1'b1;
      wr.w_data = '0;
      wr.w_strb = '0;
      wr.w_last = 1'b1;
      wr.w_data[64*status_lane+:32] = record_out.count;
      wr.w_data[64*status_lane+32+:32] = 32'(status_flags);
      wr.w_strb[8*status_lane+:8] = 8'hFF;
    end
  end

  assign beat_out_ready = (state == WRITE_DATA) && wr.w_ready;
  assign record_out_ready = ((state == WRITE_STATUS_DATA) && wr.w_ready) || drop_done;

  // Tracker entries
  assign track_push = wr.aw_valid && wr.aw_ready;
  assign track_in = '{
          status: state == WRITE_STATUS_ADDR,
          slot_last: burst_out.slot_last,
          count: record_out.count
      };

  // Responses
  assign status_issue = (state == WRITE_STATUS_ADDR) && wr.aw_ready;
  assign status_answer = wr.b_valid && track_out.status;
  assign response_error = wr.b_resp[1];
  assign slot_done_push = wr.b_valid && !track_out.status && track_out.slot_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_error <= 1'b0;
      status_in_flight <= '0;
      done_valid <= 1'b0;
      done_count <= '0;
      write_errors <= '0;
      evt_write_error <= 1'b0;
    end else begin
      evt_write_error <= wr.b_valid && response_error;
      if (wr.b_valid && response_error) write_errors <= write_errors + 32'd1;
      if (wr.b_valid && !track_out.status)
        slot_error <= !track_out.slot_last && (slot_error || response_error);

      if (status_issue != status_answer) begin
        status_in_flight <= status_issue ? status_in_flight + TRACK_COUNT_W'(1)
                                         : status_in_flight - TRACK_COUNT_W'(1);
      end

      if (wr.b_valid && track_out.status) begin
        done_valid <= 1'b1;
        done_count <= track_out.count;
      end else if (drop_done) begin
        done_valid <= 1'b1;
        done_count <= record_out.count;
      end
    end
  end

endmodule
