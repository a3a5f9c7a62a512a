// Formal harness for lip_fifo and lip_skid: nothing lost, duplicated or reordered
module queue_formal #(
    // 0 lip_fifo in flops, 1 lip_fifo on a RAM, 2 lip_skid
    parameter int KIND  = 0,
    parameter int WIDTH = 2,
    parameter int DEPTH = 4,
    parameter int WAIT_RAM = 0
) (
    input logic             clk,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             mark
);

  localparam int SIZE = (KIND == 2) ? 2 : DEPTH;
  localparam int COUNT_W = $clog2(SIZE + 1);
  localparam int WAIT_MAX = (KIND == 1) ? WAIT_RAM : 0;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;

  if (KIND == 2) begin : g_skid
    lip_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
  end else begin : g_fifo
    logic [COUNT_W-1:0] count;

    // A RAM_BITS below the array size selects the RAM with its output queue
    lip_fifo #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .RAM_BITS(KIND == 1 ? 1 : WIDTH * DEPTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy seen at the ports
  logic [COUNT_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + COUNT_W'(push) - COUNT_W'(pop);
  end

  // One entry, picked by the solver, and the number of entries ahead of it
  logic marked;
  logic done;
  logic [WIDTH-1:0] marked_data;
  logic [COUNT_W-1:0] ahead;
  logic take;

  assign take = mark && push && !marked && !done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
      done   <= 1'b0;
      ahead  <= '0;
    end else begin
      if (take) begin
        marked <= 1'b1;
        marked_data <= in_data;
        ahead <= held - COUNT_W'(pop);
      end else if (marked && pop) begin
        if (ahead == '0) begin
          marked <= 1'b0;
          done   <= 1'b1;
        end else begin
          ahead <= ahead - COUNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Occupancy and flow control
      assert (held <= COUNT_W'(SIZE));
      if (KIND == 1) assert (!out_valid || held != '0);
      else assert (out_valid == (held != '0));
      assert (in_ready == (held != COUNT_W'(SIZE)));

      // The marked entry leaves exactly when its turn comes, with its data
      if (marked) assert (ahead < held);
      if (marked && pop && ahead == '0) assert (out_data == marked_data);

      cover (done && held == COUNT_W'(SIZE));
    end
  end

  // Outputs hold while stalled
  logic stalled;
  logic [WIDTH-1:0] stalled_data;

  always_ff @(posedge clk) begin
    stalled <= rst_n && out_valid && !out_ready;
    stalled_data <= out_data;
  end

  always_comb begin
    if (rst_n && stalled) assert (out_valid && out_data == stalled_data);
  end

  // The RAM kind may show an empty head while a read is on its way, but
  // only for a bounded time
  logic [2:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || out_valid || held == '0) waiting <= '0;
    else if (waiting != 3'd7) waiting <= waiting + 3'd1;
  end

  always_comb begin
    if (rst_n) assert (waiting <= 3'(WAIT_MAX));
  end

  if (KIND != 2) begin : g_count
    always_comb begin
      if (rst_n) assert (g_fifo.count == held);
    end
  end

endmodule
