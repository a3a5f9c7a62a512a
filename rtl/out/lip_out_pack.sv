// Packs the elements of one output row into 64-byte blocks of 16-bit units
// with a strobe per unit, and cuts the blocks into bursts at run ends, 4 KB
// boundaries and MAX_BLOCKS. A burst descriptor is pushed with the burst's
// last block. Elements are 1, 2 or 4 units and aligned to their size.
module lip_out_pack
  import lip_pkg::*;
#(
    parameter int MAX_BLOCKS = 8,
    parameter int UNITS_PER_BLOCK = 32,
    parameter int UNIT_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic sample_valid,
    input logic [4*UNIT_W-1:0] sample,
    input logic [1:0] size,
    input logic [$clog2(UNITS_PER_BLOCK)-1:0] position,
    input logic run_end,
    input addr_t block_addr,

    output logic block_valid,
    output logic [UNITS_PER_BLOCK-1:0][UNIT_W-1:0] block_data,
    output logic [UNITS_PER_BLOCK-1:0] block_strobe,
    output logic burst_valid,
    output addr_t burst_addr,
    output axi_len_t burst_len
);

  localparam int BLOCK_COUNT_W = $clog2(MAX_BLOCKS + 1);
  localparam int POSITION_W = $clog2(UNITS_PER_BLOCK);

  logic [UNITS_PER_BLOCK-1:0][UNIT_W-1:0] data_q;
  logic [UNITS_PER_BLOCK-1:0] strobe_q;
  logic [UNITS_PER_BLOCK-1:0] hit;
  logic [POSITION_W-1:0] element_mask;
  logic block_full;
  logic [BLOCK_COUNT_W-1:0] blocks;
  addr_t start_addr;
  logic [BLOCK_COUNT_W-1:0] blocks_next;

  // Units of the element
  assign element_mask = ~((POSITION_W'(1) << size) - POSITION_W'(1));

  always_comb begin
    for (int unit = 0; unit < UNITS_PER_BLOCK; unit++) begin
      hit[unit] = (POSITION_W'(unit) & element_mask) == (position & element_mask);
    end
  end

  // Block assembly
  always_comb begin
    block_data   = data_q;
    block_strobe = strobe_q;
    for (int unit = 0; unit < UNITS_PER_BLOCK; unit++) begin
      logic [1:0] part;
      part = 2'(POSITION_W'(unit) & ~element_mask);
      if (hit[unit]) begin
        block_data[unit]   = sample[UNIT_W*part+:UNIT_W];
        block_strobe[unit] = 1'b1;
      end
    end
  end

  assign block_full  = (position | ~element_mask) == POSITION_W'(UNITS_PER_BLOCK - 1);
  assign block_valid = sample_valid && (block_full || run_end);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      strobe_q <= '0;
    end else if (block_valid) begin
      strobe_q <= '0;
    end else if (sample_valid) begin
      strobe_q <= block_strobe;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) data_q <= block_data;
  end

  // Burst cuts
  assign blocks_next = blocks + BLOCK_COUNT_W'(1);
  assign burst_valid = block_valid
      && (run_end || block_addr[11:6] == '1 || blocks_next == BLOCK_COUNT_W'(MAX_BLOCKS));
  assign burst_addr = (blocks == '0) ? block_addr : start_addr;
  assign burst_len = axi_len_t'(2 * int'(blocks_next) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      blocks <= '0;
    end else if (block_valid) begin
      blocks <= burst_valid ? '0 : blocks_next;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid && blocks == '0) start_addr <= block_addr;
  end

endmodule
