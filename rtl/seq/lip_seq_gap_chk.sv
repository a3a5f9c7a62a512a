// Pass-gap counter of the sequencer checker and the sequencer proof
module lip_seq_gap_chk
  import lip_pkg::*;
  import lip_seq_program_chk::*;
#(
    parameter int BUILD = BUILD_RD
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic load_req,
    input logic load_live,
    input pass_t ctl_pass,
    input logic [31:0] prm_p0,
    input log2n_t prm_log2_np,
    input logic prm_channel,
    input logic [1:0] done_valid,
    input logic [1:0][31:0] done_count,
    input logic step,
    input logic held,
    input logic [1:0] abort,
    input logic queue_empty,
    input logic [UNIT_COUNT-1:0] busy,
    input logic head_owed,
    output logic [3:0] gap
);

  localparam pass_t FIRST_PASS = program_first(BUILD);

  // The gap counts cycles in which a job waits, every unit is idle, no load
  // is asked for or runs, and nothing holds the sequencer: no step request,
  // no hold, no ABORT, no raw pass whose segment ingest has not finished,
  // and no SUBMIT copy still owed to the oldest job (head_owed).
  logic [31:0] seg_last;
  logic raw_wait;
  logic raw_wait_q;
  logic step_q;
  logic [1:0] abort_q;
  logic blocked;

  assign seg_last = prm_p0 + (32'd1 << prm_log2_np) - 32'd1;
  assign raw_wait = ctl_pass == FIRST_PASS &&
      !(done_valid[prm_channel] && (done_count[prm_channel] - seg_last < 32'h8000_0000));

  assign blocked = raw_wait || raw_wait_q || step || step_q || held || abort != '0 ||
      abort_q != '0 || queue_empty || busy != '0 || head_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= '0;
      raw_wait_q <= 1'b0;
      step_q <= 1'b0;
      abort_q <= '0;
    end else begin
      raw_wait_q <= raw_wait;
      step_q <= step;
      abort_q <= abort;
      if (start || stop || load_req || load_live || blocked) gap <= '0;
      else if (gap != 4'hf) gap <= gap + 4'd1;
    end
  end

endmodule
