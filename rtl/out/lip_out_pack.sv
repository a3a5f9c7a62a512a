// Packs the kept samples of one output row into 64-byte blocks with a strobe
// per sample, and cuts the blocks into bursts at run ends, 4 KB boundaries
// and MAX_BLOCKS. A burst descriptor is pushed with the burst's last block.
module lip_out_pack
  import lip_pkg::*;
#(
    parameter int MAX_BLOCKS = 8,
    parameter int SAMPLES_PER_BLOCK = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic sample_valid,
    input cplx_t sample,
    input logic [2:0] position,
    input logic run_end,
    input addr_t block_addr,

    output logic block_valid,
    output logic [SAMPLES_PER_BLOCK-1:0][CPLX_W-1:0] block_data,
    output logic [SAMPLES_PER_BLOCK-1:0] block_strobe,
    output logic burst_valid,
    output addr_t burst_addr,
    output axi_len_t burst_len
);

  localparam int BLOCK_COUNT_W = $clog2(MAX_BLOCKS + 1);

  logic [SAMPLES_PER_BLOCK-1:0][CPLX_W-1:0] data_q;
  logic [SAMPLES_PER_BLOCK-1:0] strobe_q;
  logic [BLOCK_COUNT_W-1:0] blocks;
  addr_t start_addr;
  logic [BLOCK_COUNT_W-1:0] blocks_next;

  // Block assembly
  always_comb begin
    block_data = data_q;
    block_strobe = strobe_q;
    block_data[position] = sample;
    block_strobe[position] = 1'b1;
  end

  assign block_valid = sample_valid && (position == 3'(SAMPLES_PER_BLOCK - 1) || run_end);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      strobe_q <= '0;
    end else if (block_valid) begin
      strobe_q <= '0;
    end else if (sample_valid) begin
      strobe_q[position] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) data_q[position] <= sample;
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
