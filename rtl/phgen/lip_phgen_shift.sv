// Per-line RCMC shift words of pass C. The geometry engine stores the start
// and slope of each bin of a group into one of two banks, and the bank is
// full with its fourth bin. The words leave one per line in bin order,
// tagged like the data, and a bank is free again once its fourth word has
// been taken.
module lip_phgen_shift
  import lip_pkg::*;
#(
    parameter int GROUP_W = LOG2_N_MAX - 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   store,
    input  logic                   store_bank,
    input  logic            [ 1:0] store_bin,
    input  logic            [95:0] start,
    input  logic            [63:0] slope,
    output logic            [ 1:0] bank_full,
           lip_shift_if.src        shift
);

  localparam int BINS = 4;

  logic [95:0] bank_start[2][BINS];
  logic [63:0] bank_slope[2][BINS];
  logic [GROUP_W-1:0] group;
  logic [1:0] bin;
  logic take;

  assign take = bank_full[group[0]] && (!shift.valid || shift.ready);

  // Banks
  always_ff @(posedge clk) begin
    if (store) begin
      bank_start[store_bank][store_bin] <= start;
      bank_slope[store_bank][store_bin] <= slope;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bank_full <= '0;
      group <= '0;
      bin <= '0;
    end else begin
      if (store && store_bin == 2'(BINS - 1)) bank_full[store_bank] <= 1'b1;
      if (take) begin
        bin <= bin + 2'd1;
        if (bin == 2'd3) begin
          bank_full[group[0]] <= 1'b0;
          group <= group + 1'b1;
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shift.valid <= 1'b0;
    end else if (take) begin
      shift.valid <= 1'b1;
    end else if (shift.ready) begin
      shift.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      shift.start <= bank_start[group[0]][bin];
      shift.slope <= bank_slope[group[0]][bin];
      shift.tag   <= {group[5:0], bin};
    end
  end

endmodule
