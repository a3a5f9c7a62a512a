// Per-line RCMC shift of lip_rcmc. Start and slope words are held per bin
// until the line's first output beat, and each later beat of the bin adds the
// slope to the bin's own Q32.64 state. The 96-bit add is split into the 64-bit
// fraction add and a carry into the integer part one stage later. Every stage
// loads on en, so a beat and its payload stay together under stalls.
module lip_rcmc_shift
  import lip_pkg::*;
  import lip_interp_pkg::*;
#(
    parameter int PAYLOAD_W = 8,
    parameter int PHASE_W   = $clog2(INTERP_PHASES),
    parameter int OFFSET_W  = 7
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            active,
    input  logic                            en,
           lip_shift_if.snk                 shift,
    output logic            [          3:0] line_loaded,
    input  logic                            issue,
    input  logic            [          1:0] issue_bin,
    input  logic                            issue_first,
    input  logic            [PAYLOAD_W-1:0] issue_payload,
    output logic                            out_valid,
    output logic            [PAYLOAD_W-1:0] out_payload,
    output tag_t                            out_tag,
    output logic            [ OFFSET_W-1:0] out_offset   [2],
    output logic            [  PHASE_W-1:0] out_phase    [2],
    output logic            [          1:0] out_over
);

  localparam int INT_W = 32;
  localparam int FRAC_W = 64;
  localparam logic [INT_W-1:0] SHIFT_LIMIT = 64;

  // Start words waiting for their line
  logic [1:0] shift_bin;
  logic [INT_W-1:0] next_int[4];
  logic [FRAC_W-1:0] next_frac[4];
  logic [FRAC_W-1:0] next_slope[4];
  tag_t next_tag[4];

  // Running state per bin
  logic [INT_W-1:0] state_int[4];
  logic [FRAC_W-1:0] state_frac[4];
  logic [FRAC_W-1:0] state_slope[4];
  tag_t state_tag[4];

  // Stage 1: selected state
  logic valid_1;
  logic [PAYLOAD_W-1:0] payload_1;
  logic [1:0] bin_1;
  tag_t tag_1;
  logic [INT_W-1:0] int_1;
  logic [FRAC_W-1:0] frac_1;
  logic [FRAC_W-1:0] slope_1;

  // Stage 2: fraction sums
  logic [FRAC_W:0] lane1_sum;
  logic [FRAC_W:0] next_sum;
  logic valid_2;
  logic [PAYLOAD_W-1:0] payload_2;
  logic [1:0] bin_2;
  tag_t tag_2;
  logic [INT_W-1:0] int_2;
  logic [FRAC_W-1:0] frac_2[2];
  logic lane1_carry_2;
  logic [1:0] next_carry_2;

  // Stage 3: integer parts
  logic [INT_W-1:0] lane1_int;
  logic [INT_W-1:0] next_int_sum;
  logic valid_3;
  logic [PAYLOAD_W-1:0] payload_3;
  tag_t tag_3;
  logic [INT_W-1:0] int_3[2];
  logic [FRAC_W-1:0] frac_3[2];

  // Shift words arrive in bin order, one slot per bin
  assign shift.ready = active && !line_loaded[shift_bin];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shift_bin   <= '0;
      line_loaded <= '0;
    end else begin
      if (shift.valid && shift.ready) shift_bin <= shift_bin + 2'd1;
      for (int bin = 0; bin < 4; bin++) begin
        if (shift.valid && shift.ready && shift_bin == 2'(bin)) begin
          line_loaded[bin] <= 1'b1;
        end else if (issue && issue_first && issue_bin == 2'(bin)) begin
          line_loaded[bin] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift.valid && shift.ready) begin
      next_int[shift_bin]   <= shift.start[FRAC_W+:INT_W];
      next_frac[shift_bin]  <= shift.start[FRAC_W-1:0];
      next_slope[shift_bin] <= shift.slope;
      next_tag[shift_bin]   <= shift.tag;
    end
  end

  // Issue: a line's first beat starts from its start word
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_1 <= 1'b0;
    end else if (en) begin
      valid_1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (en && issue) begin
      payload_1 <= issue_payload;
      bin_1 <= issue_bin;
      if (issue_first) begin
        int_1 <= next_int[issue_bin];
        frac_1 <= next_frac[issue_bin];
        slope_1 <= next_slope[issue_bin];
        tag_1 <= next_tag[issue_bin];
        state_slope[issue_bin] <= next_slope[issue_bin];
        state_tag[issue_bin] <= next_tag[issue_bin];
      end else begin
        int_1   <= state_int[issue_bin];
        frac_1  <= state_frac[issue_bin];
        slope_1 <= state_slope[issue_bin];
        tag_1   <= state_tag[issue_bin];
      end
    end
  end

  // Fraction adds. The next beat of the bin is two cells on, and twice the
  // slope can carry two into the integer part.
  assign lane1_sum = {1'b0, frac_1} + {1'b0, slope_1};
  assign next_sum  = {1'b0, frac_1} + {1'b0, slope_1[FRAC_W-2:0], 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_2 <= 1'b0;
    end else if (en) begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_1) begin
      payload_2 <= payload_1;
      bin_2 <= bin_1;
      tag_2 <= tag_1;
      int_2 <= int_1;
      frac_2[0] <= frac_1;
      frac_2[1] <= lane1_sum[FRAC_W-1:0];
      lane1_carry_2 <= lane1_sum[FRAC_W];
      next_carry_2 <= 2'(next_sum[FRAC_W]) + 2'(slope_1[FRAC_W-1]);
      state_frac[bin_1] <= next_sum[FRAC_W-1:0];
    end
  end

  // Integer carries
  assign lane1_int = int_2 + INT_W'(lane1_carry_2);
  assign next_int_sum = int_2 + INT_W'(next_carry_2);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_3 <= 1'b0;
    end else if (en) begin
      valid_3 <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_2) begin
      payload_3 <= payload_2;
      tag_3 <= tag_2;
      int_3[0] <= int_2;
      int_3[1] <= lane1_int;
      frac_3 <= frac_2;
      state_int[bin_2] <= next_int_sum;
    end
  end

  // Offset and phase, clipped at exactly 64 cells
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_3) begin
      out_payload <= payload_3;
      out_tag <= tag_3;
      for (int lane = 0; lane < 2; lane++) begin
        if (int_3[lane] >= SHIFT_LIMIT) begin
          out_offset[lane] <= OFFSET_W'(SHIFT_LIMIT);
          out_phase[lane]  <= '0;
        end else begin
          out_offset[lane] <= int_3[lane][OFFSET_W-1:0];
          out_phase[lane]  <= frac_3[lane][FRAC_W-1-:PHASE_W];
        end
        out_over[lane] <= (int_3[lane] > SHIFT_LIMIT) ||
            (int_3[lane] == SHIFT_LIMIT && frac_3[lane] != '0);
      end
    end
  end

endmodule
