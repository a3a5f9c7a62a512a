// Completion record store of DONE_DEPTH entries. Up to nine records are
// written in one cycle, and none is ever overwritten, because SUBMIT keeps a
// free entry for every job that is queued or active.
module lip_seq_rec
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [3:0] write_count,
    input job_record_t [QUEUE_DEPTH:0] write_rec,
    input logic pop,

    output logic rec_valid,
    output job_record_t rec,
    output rec_count_t rec_count
);

  localparam int PTR_W = $clog2(DONE_DEPTH);
  typedef logic [PTR_W-1:0] ptr_t;

  job_record_t entries[DONE_DEPTH];
  ptr_t read_ptr;
  ptr_t write_ptr;
  rec_count_t count;
  ptr_t [DONE_DEPTH-1:0] offset;
  logic popped;

  assign popped = pop && (count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      read_ptr <= read_ptr + ptr_t'(popped);
      write_ptr <= write_ptr + ptr_t'(write_count);
      count <= count - rec_count_t'(popped) + rec_count_t'(write_count);
    end
  end

  // Entries are data and stay unreset
  always_comb begin
    for (int i = 0; i < DONE_DEPTH; i++) offset[i] = ptr_t'(i) - write_ptr;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DONE_DEPTH; i++) begin
      if ({1'b0, offset[i]} < rec_count_t'(write_count)) entries[i] <= write_rec[offset[i]];
    end
  end

  assign rec_valid = count != '0;
  assign rec = entries[read_ptr];
  assign rec_count = count;

endmodule
