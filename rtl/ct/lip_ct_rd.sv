// Corner-turn reader. It walks the read addresses of the pass as bursts,
// reserves room in the return buffer for every burst before its AR goes out,
// and writes each returning beat into that buffer. Passes R, W and T read
// tables linearly, pass A reads the slot status words and then one ring slot
// per pulse, and passes B, C and D read one two-beat burst per work block. S1
// reads the status words too and then the CS ring one block per read, cell
// pair by cell pair, and S2 reads the auxiliary buffer linearly.
module lip_ct_rd
  import lip_pkg::*;
#(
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
    input logic [19:0] p0_low,
    input addr_t work_base,
    input addr_t rtable_base,
    input addr_t atable_base,
    input addr_t aux_base,
    input addr_t ring_base,
    input addr_t status_base,
    input logic [4:0] log2_slots,

    output logic active,
    output logic idle_reads,
    output logic [8:0] reads_in_flight,
    output logic [RBUF_LOG2:0] reserved,

    lip_rd_if.src rd,

    input  logic                pop,
    output logic  [RBUF_LOG2:0] stored,
    output beat_t               pop_data
);

  localparam int RBUF_DEPTH = 1 << RBUF_LOG2;
  localparam int LEFT_W = 2 * LOG2_N;
  localparam int LEN_W = 8;
  localparam int TABLE_BURST = 16;
  localparam int RAW_BURST = 16;
  localparam int BLOCK_BURST = 2;
  localparam int BLOCK_BYTES = 64;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STATUS_START,
    ST_STATUS,
    ST_SLOT,
    ST_SLOT_SHIFT,
    ST_SLOT_ADDR,
    ST_COLUMN_START,
    ST_COLUMN_ADDR,
    ST_LINEAR,
    ST_DRAIN
  } state_t;

  state_t state;
  pass_t pass_q;

  addr_t addr;
  addr_t row_addr;
  addr_t stride;
  logic [LEFT_W-1:0] left;
  logic [LEN_W-1:0] max_burst;

  logic [LOG2_N-1:0] cell_pair;
  logic [LOG2_N-1:0] group;
  logic [LOG2_N:0] pulse;
  logic [19:0] slot;
  logic [19:0] slot_mask;
  logic [19:2] slot_first;
  logic [17:0] status_beat;
  addr_t slot_offset;
  logic second_table;

  // CS ring walk, one column of blocks per cell pair
  addr_t column_base;
  logic [17:0] block;
  logic [LOG2_N:0] line_beats;
  logic [LOG2_N:0] beats_left;
  logic column_wrap;
  logic line_end;

  logic [RBUF_LOG2:0] credits;
  logic [RBUF_LOG2:0] write_ptr;
  logic [RBUF_LOG2:0] read_ptr;

  logic [LEN_W-1:0] to_page;
  logic [LEN_W-1:0] burst_len;
  logic ar_free;
  logic issuing;
  logic load;
  logic ar_fire;
  logic r_end;
  logic last_group;
  logic last_cell_pair;

  logic [LOG2_N:0] n_r;
  logic [LOG2_N:0] n_p;
  logic [LOG2_N-1:0] groups;

  assign n_r = (LOG2_N + 1)'(1) << log2_nr;
  assign n_p = (LOG2_N + 1)'(1) << log2_np;
  assign groups = LOG2_N'(n_p >> 2);

  // Burst length
  always_comb begin
    to_page   = LEN_W'((13'(PAGE_BYTES) - {1'b0, addr[11:0]}) >> 5);
    burst_len = max_burst;
    if (left < LEFT_W'(burst_len)) burst_len = LEN_W'(left);
    if (to_page < burst_len) burst_len = to_page;
  end

  assign slot_first = p0_low[19:2] & slot_mask[19:2];
  assign ar_free = !rd.ar_valid || rd.ar_ready;
  assign issuing = (state == ST_LINEAR) || (state == ST_STATUS);
  assign load = issuing && !stop && ar_free && (left != '0) && ((RBUF_LOG2 + 1)'(burst_len) <= credits);
  assign ar_fire = rd.ar_valid && rd.ar_ready;
  assign r_end = rd.r_valid && rd.r_last;
  assign last_group = group == groups - LOG2_N'(1);
  assign last_cell_pair = cell_pair == cell_pairs - LOG2_N'(1);
  assign column_wrap = block == 18'(slot_mask >> 2);
  assign line_end = beats_left == (LOG2_N + 1)'(1);

  // Address walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_q <= PASS_NONE;
      rd.ar_valid <= 1'b0;
      left <= '0;
    end else begin
      if (ar_fire) rd.ar_valid <= 1'b0;

      if (load) begin
        rd.ar_valid <= 1'b1;
        rd.ar_addr  <= addr;
        rd.ar_len   <= burst_len - LEN_W'(1);
      end

      unique case (state)
        ST_IDLE: begin
          if (go) begin
            pass_q <= pass;
            state  <= ST_SETUP;
          end
        end

        ST_SETUP: begin
          state <= ST_LINEAR;
          unique case (pass_q)
            PASS_R: begin
              addr <= rtable_base;
              max_burst <= LEN_W'(TABLE_BURST);
              left <= replica ? LEFT_W'(chirp_len >> 2) : (LEFT_W'(chirp_len) + LEFT_W'(7)) >> 3;
            end
            PASS_W: begin
              addr <= atable_base;
              max_burst <= LEN_W'(TABLE_BURST);
              left <= LEFT_W'(n_p >> 3);
            end
            PASS_T: begin
              addr <= rtable_base;
              max_burst <= LEN_W'(BLOCK_BURST);
              left <= LEFT_W'(n_r >> 3);
            end
            PASS_S2: begin
              addr <= aux_base;
              max_burst <= LEN_W'(BLOCK_BURST);
              left <= LEFT_W'(1) << (5'(log2_nr) + 5'(log2_np) - 5'd2);
            end
            PASS_A, PASS_S1: begin
              slot_mask <= 20'((21'd1 << log2_slots) - 21'd1);
              max_burst <= LEN_W'(1);
              left <= LEFT_W'(n_p >> 2) + LEFT_W'(p0_low[1:0] != 2'd0);
              state <= ST_STATUS_START;
            end
            PASS_B, PASS_D: begin
              addr <= work_base;
              max_burst <= LEN_W'(BLOCK_BURST);
              left <= LEFT_W'(cell_pairs) << (log2_np - log2n_t'(1));
            end
            PASS_C: begin
              addr <= work_base;
              row_addr <= work_base;
              stride <= addr_t'(BLOCK_BYTES) << (log2_np - log2n_t'(2));
              max_burst <= LEN_W'(BLOCK_BURST);
              left <= LEFT_W'(BLOCK_BURST);
              cell_pair <= '0;
              group <= '0;
            end
            default: state <= ST_IDLE;
          endcase
          pulse <= '0;
          second_table <= 1'b0;
        end

        ST_STATUS_START: begin
          status_beat <= slot_first[19:2];
          addr <= status_base + (addr_t'(slot_first[19:2]) << 5);
          state <= ST_STATUS;
        end

        // Status words, one beat of four slots per read, wrapping at the ring end
        ST_STATUS: begin
          if (load) begin
            left <= left - LEFT_W'(1);
            if (status_beat == 18'(slot_mask >> 2)) begin
              status_beat <= '0;
              addr <= status_base;
            end else begin
              status_beat <= status_beat + 18'd1;
              addr <= addr + addr_t'(BEAT_BYTES);
            end
            if (left == LEFT_W'(1)) begin
              max_burst <= (pass_q == PASS_S1) ? LEN_W'(1) : LEN_W'(RAW_BURST);
              state <= (pass_q == PASS_S1) ? ST_COLUMN_START : ST_SLOT;
            end
          end
        end

        // Ring slot of the next pulse
        ST_SLOT: begin
          slot  <= (p0_low + 20'(pulse)) & slot_mask;
          state <= ST_SLOT_SHIFT;
        end

        ST_SLOT_SHIFT: begin
          slot_offset <= addr_t'(slot) << (5'(log2_nr) + 5'd2);
          state <= ST_SLOT_ADDR;
        end

        ST_SLOT_ADDR: begin
          addr  <= ring_base + slot_offset;
          left  <= LEFT_W'(n_r >> 3);
          pulse <= pulse + (LOG2_N + 1)'(1);
          state <= ST_LINEAR;
        end

        // First block of the segment in the column of cell pair 0
        ST_COLUMN_START: begin
          column_base <= ring_base;
          stride <= addr_t'(8) << log2_slots;
          row_addr <= ring_base + (addr_t'(slot_first) << 5);
          line_beats <= (n_p >> 2) + (LOG2_N + 1)'(p0_low[1:0] != 2'd0);
          cell_pair <= '0;
          state <= ST_COLUMN_ADDR;
        end

        ST_COLUMN_ADDR: begin
          addr <= row_addr;
          block <= slot_first;
          beats_left <= line_beats;
          left <= LEFT_W'(1);
          state <= ST_LINEAR;
        end

        ST_LINEAR: begin
          if (load) begin
            left <= left - LEFT_W'(burst_len);
            addr <= addr + (addr_t'(burst_len) << 5);
            if (pass_q == PASS_S1) begin
              // One block per read, wrapping within the column
              left <= LEFT_W'(1);
              beats_left <= beats_left - (LOG2_N + 1)'(1);
              if (column_wrap) begin
                block <= '0;
                addr  <= column_base;
              end else begin
                block <= block + 18'd1;
              end
              if (line_end) begin
                cell_pair <= cell_pair + LOG2_N'(1);
                column_base <= column_base + stride;
                row_addr <= row_addr + stride;
                addr <= row_addr + stride;
                block <= slot_first;
                beats_left <= line_beats;
                if (last_cell_pair) state <= ST_DRAIN;
              end
            end else if (pass_q == PASS_T && !second_table && left == LEFT_W'(burst_len)) begin
              second_table <= 1'b1;
              addr <= atable_base;
              left <= LEFT_W'(n_p >> 3);
            end else if (pass_q == PASS_C) begin
              left <= LEFT_W'(BLOCK_BURST);
              if (last_cell_pair) begin
                cell_pair <= '0;
                group <= group + LOG2_N'(1);
                row_addr <= row_addr + addr_t'(BLOCK_BYTES);
                addr <= row_addr + addr_t'(BLOCK_BYTES);
                if (last_group) state <= ST_DRAIN;
              end else begin
                cell_pair <= cell_pair + LOG2_N'(1);
                addr <= addr + stride;
              end
            end else if (left == LEFT_W'(burst_len)) begin
              if (pass_q == PASS_A && pulse != n_p) begin
                state <= ST_SLOT;
              end else begin
                state <= ST_DRAIN;
              end
            end
          end
        end

        ST_DRAIN: begin
          if (!rd.ar_valid && reads_in_flight == '0) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase

      if (stop && state != ST_IDLE) state <= ST_DRAIN;
    end
  end

  assign active = state != ST_IDLE;
  assign idle_reads = (state == ST_IDLE) || (state == ST_DRAIN && !rd.ar_valid && reads_in_flight == '0);

  // Reservation and reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= (RBUF_LOG2 + 1)'(RBUF_DEPTH);
      reads_in_flight <= '0;
    end else begin
      credits <= credits - (load ? (RBUF_LOG2 + 1)'(burst_len) : '0) + (RBUF_LOG2 + 1)'(pop);
      if (ar_fire != r_end) begin
        reads_in_flight <= ar_fire ? reads_in_flight + 9'd1 : reads_in_flight - 9'd1;
      end
    end
  end

  assign reserved = (RBUF_LOG2 + 1)'(RBUF_DEPTH) - credits;

  // Return buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (rd.r_valid) write_ptr <= write_ptr + (RBUF_LOG2 + 1)'(1);
      if (pop) read_ptr <= read_ptr + (RBUF_LOG2 + 1)'(1);
    end
  end

  assign stored = write_ptr - read_ptr;

  lip_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RBUF_DEPTH)
  ) u_return_buffer (
      .clk  (clk),
      .we   (rd.r_valid),
      .waddr(write_ptr[RBUF_LOG2-1:0]),
      .wdata(rd.r_data),
      .re   (pop),
      .raddr(read_ptr[RBUF_LOG2-1:0]),
      .rdata(pop_data)
  );

endmodule
