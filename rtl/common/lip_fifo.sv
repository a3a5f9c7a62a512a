// Valid/ready FIFO of DEPTH entries. Arrays up to RAM_BITS bits are flops
// with the head read straight from the array. Larger ones are kept in a
// lip_ram_1r1w, which prefetches into a small flop queue at the output to
// hide the read latency, so both kinds run at one entry per cycle. in_ready
// and out_valid depend only on registers, and an entry pushed into an empty
// FIFO of either kind is at the head in the next cycle.
module lip_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int RAM_BITS = 4096,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  import lip_pkg::RAM_RD_LAT;

  localparam bit USE_RAM = WIDTH * DEPTH > RAM_BITS;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_ready = count != COUNT_W'(DEPTH);

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + COUNT_W'(1) : count - COUNT_W'(1);
    end
  end

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr, int size);
    return (ptr == PTR_W'(size - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push) wr_ptr <= next_ptr(wr_ptr, DEPTH);
        if (pop) rd_ptr <= next_ptr(rd_ptr, DEPTH);
      end
    end

    always_ff @(posedge clk) begin
      if (push) mem[wr_ptr] <= in_data;
    end

    assign out_valid = count != '0;
    assign out_data  = mem[rd_ptr];

  end else begin : g_ram

    // Output queue deep enough to cover the RAM read latency at full rate
    localparam int OUT_DEPTH = RAM_RD_LAT + 2;
    localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;
    logic [COUNT_W-1:0] ram_level;
    logic [RAM_RD_LAT-1:0] in_flight;
    logic [OUT_COUNT_W-1:0] in_flight_count;
    logic [OUT_COUNT_W-1:0] out_count;
    logic [OUT_PTR_W-1:0] out_wr_ptr;
    logic [OUT_PTR_W-1:0] out_rd_ptr;
    logic [WIDTH-1:0] out_mem[OUT_DEPTH];
    logic [WIDTH-1:0] ram_rdata;
    logic bypass;
    logic ram_push;
    logic read;
    logic land;
    logic out_push;

    // With nothing in the RAM or on its way out of it, a new entry goes
    // straight to the output queue. A landing read and a bypass never meet,
    // because a bypass needs no read in flight.
    assign bypass = (ram_level == '0) && (in_flight_count == '0) &&
        (out_count != OUT_COUNT_W'(OUT_DEPTH));
    assign ram_push = push && !bypass;
    assign read = (ram_level != '0) && (out_count + in_flight_count < OUT_COUNT_W'(OUT_DEPTH));
    assign land = in_flight[RAM_RD_LAT-1];
    assign out_push = land || (push && bypass);

    lip_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_push),
        .waddr(wr_ptr),
        .wdata(in_data),
        .re   (read),
        .raddr(rd_ptr),
        .rdata(ram_rdata)
    );

    // RAM side
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        ram_level <= '0;
        in_flight <= '0;
        in_flight_count <= '0;
      end else begin
        if (ram_push) wr_ptr <= next_ptr(wr_ptr, DEPTH);
        if (read) rd_ptr <= next_ptr(rd_ptr, DEPTH);
        if (ram_push != read) begin
          ram_level <= ram_push ? ram_level + COUNT_W'(1) : ram_level - COUNT_W'(1);
        end
        in_flight <= {in_flight[RAM_RD_LAT-2:0], read};
        if (read != land) begin
          in_flight_count <= read ? in_flight_count + OUT_COUNT_W'(1)
                                  : in_flight_count - OUT_COUNT_W'(1);
        end
      end
    end

    // Output queue
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_count  <= '0;
        out_wr_ptr <= '0;
        out_rd_ptr <= '0;
      end else begin
        if (out_push != pop) begin
          out_count <= out_push ? out_count + OUT_COUNT_W'(1) : out_count - OUT_COUNT_W'(1);
        end
        if (out_push) begin
          out_wr_ptr <= (out_wr_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_wr_ptr + OUT_PTR_W'(1);
        end
        if (pop)
          out_rd_ptr <= (out_rd_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_rd_ptr + OUT_PTR_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (out_push) out_mem[out_wr_ptr] <= land ? ram_rdata : in_data;
    end

    assign out_valid = out_count != '0;
    assign out_data  = out_mem[out_rd_ptr];

  end

endmodule
