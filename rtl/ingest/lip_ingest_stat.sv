// Sample count, sums and power of the written samples of one channel
module lip_ingest_stat (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        valid,
    input  logic [31:0] sample,
    output logic [63:0] samples,
    output logic [63:0] sum_i,
    output logic [63:0] sum_q,
    output logic [63:0] power
);

  logic               sample_valid;
  logic signed [15:0] sample_i;
  logic signed [15:0] sample_q;
  logic               square_valid;
  logic signed [31:0] square_i;
  logic signed [31:0] square_q;
  logic               energy_valid;
  logic        [32:0] energy;

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
    end else begin
      sample_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      sample_i <= sample[15:0];
      sample_q <= sample[31:16];
    end
  end

  // Squares, then their sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      energy_valid <= 1'b0;
    end else begin
      square_valid <= sample_valid;
      energy_valid <= square_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      square_i <= sample_i * sample_i;
      square_q <= sample_q * sample_q;
    end
    if (square_valid) energy <= {1'b0, 32'(square_i)} + {1'b0, 32'(square_q)};
  end

  // Accumulators
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples <= '0;
      sum_i   <= '0;
      sum_q   <= '0;
      power   <= '0;
    end else begin
      if (sample_valid) begin
        samples <= samples + 64'd1;
        sum_i   <= sum_i + 64'(sample_i);
        sum_q   <= sum_q + 64'(sample_q);
      end
      if (energy_valid) power <= power + 64'(energy);
    end
  end

endmodule
