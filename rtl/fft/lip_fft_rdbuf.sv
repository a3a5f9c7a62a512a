// Holds RAM read data until the enable-driven pipeline takes it
module lip_fft_rdbuf
  import lip_pkg::*;
#(
    parameter int WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             en,
    input  logic             read,
    input  logic [WIDTH-1:0] rdata,
    output logic [WIDTH-1:0] data
);

  // A read issued at one tick is taken RAM_RD_LAT ticks later, but its data lands
  // RAM_RD_LAT clocks later, which is earlier whenever the pipeline stalls. The
  // landed words wait here, so at most RAM_RD_LAT of them are ever held.
  localparam int DEPTH = RAM_RD_LAT;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [RAM_RD_LAT-1:0] issued;
  logic [RAM_RD_LAT-1:0] in_flight;
  logic land;
  logic take;
  logic push;
  logic pop;
  logic [COUNT_W-1:0] count;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [WIDTH-1:0] held[DEPTH];

  assign land = in_flight[RAM_RD_LAT-1];
  assign take = en && issued[RAM_RD_LAT-1];
  assign pop  = take && (count != '0);
  assign push = land && !(take && (count == '0));
  assign data = (count == '0) ? rdata : held[rd_ptr];

  // Reads in ticks and in clocks
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issued <= '0;
      in_flight <= '0;
    end else begin
      if (en) issued <= {issued[RAM_RD_LAT-2:0], read};
      in_flight <= {in_flight[RAM_RD_LAT-2:0], en && read};
    end
  end

  // Landed words
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count  <= '0;
      wr_ptr <= '0;
      rd_ptr <= '0;
    end else begin
      if (push != pop) count <= push ? count + COUNT_W'(1) : count - COUNT_W'(1);
      if (push) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + PTR_W'(1);
      if (pop) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + PTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (push) held[wr_ptr] <= rdata;
  end

endmodule
