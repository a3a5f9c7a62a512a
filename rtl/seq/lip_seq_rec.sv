// Completion record FIFO. Up to eight records are written in one cycle, and
// when the FIFO would overflow the oldest records are overwritten.
module lip_seq_rec
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [3:0] write_count,
    input job_record_t [QUEUE_DEPTH-1:0] write_rec,
    input logic pop,

    output logic rec_valid,
    output job_record_t rec,
    output logic [3:0] rec_count
);

  localparam logic [4:0] DEPTH = 5'(QUEUE_DEPTH);

  job_record_t entries[QUEUE_DEPTH];
  slot_t read_ptr;
  slot_t write_ptr;
  logic [3:0] count;
  slot_t [QUEUE_DEPTH-1:0] offset;

  logic popped;
  slot_t read_after_pop;
  logic [4:0] total;
  slot_t read_ptr_d;
  logic [3:0] count_d;

  // Pointer update, pop before write
  always_comb begin
    popped = pop && (count != 4'd0);
    read_after_pop = read_ptr + slot_t'(popped);
    total = 5'(count) - 5'(popped) + 5'(write_count);
    if (total > DEPTH) begin
      read_ptr_d = read_after_pop + slot_t'(total - DEPTH);
      count_d = 4'(QUEUE_DEPTH);
    end else begin
      read_ptr_d = read_after_pop;
      count_d = total[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      read_ptr <= read_ptr_d;
      write_ptr <= write_ptr + slot_t'(write_count);
      count <= count_d;
    end
  end

  // Entries are data and stay unreset
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) offset[i] = slot_t'(i) - write_ptr;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ({1'b0, offset[i]} < write_count) entries[i] <= write_rec[offset[i]];
    end
  end

  assign rec_valid = count != 4'd0;
  assign rec = entries[read_ptr];
  assign rec_count = count;

endmodule
