// Response side of the memory port. B and R are registered once and routed
// to their source by ID. Each write source has an outstanding count, and for
// the processing sources and the read the count is the depth of a FIFO of
// burst start addresses. Responses of one ID return in order, so a response
// always belongs to the burst at the FIFO head, and a non-OKAY one is
// reported on the error event in the same cycle as its B or R reaches the
// source.
module lip_axi_resp
  import lip_pkg::*;
  import lip_axi_pkg::*;
#(
    parameter int WR_TRACK_DEPTH = 128,
    parameter int RD_TRACK_DEPTH = 256,
    parameter int INGEST_OUTSTANDING = 256
) (
    input logic clk,
    input logic rst_n,

    // Accepted requests
    input  logic  [WR_SRC_COUNT-1:0] wr_accept,
    input  addr_t                    wr_accept_addr,
    output logic  [WR_SRC_COUNT-1:0] wr_room,
    input  logic                     rd_accept,
    input  addr_t                    rd_accept_addr,
    output logic                     rd_room,

    // Master port
    input axi_id_t bid,
    input resp_t   bresp,
    input logic    bvalid,
    input axi_id_t rid,
    input beat_t   rdata,
    input resp_t   rresp,
    input logic    rlast,
    input logic    rvalid,

    // Sources
    output logic  [WR_SRC_COUNT-1:0] b_valid,
    output resp_t                    b_resp,
    output logic                     r_valid,
    output beat_t                    r_data,
    output logic                     r_last,
    output resp_t                    r_resp,

    // Error events of the processing sources
    output logic  err,
    output logic  err_write,
    output resp_t err_resp,
    output addr_t err_addr,

    output logic idle
);

  localparam int WR_COUNT_W = $clog2(
      ((WR_TRACK_DEPTH > INGEST_OUTSTANDING) ? WR_TRACK_DEPTH : INGEST_OUTSTANDING) + 1
  );
  localparam int RD_COUNT_W = $clog2(RD_TRACK_DEPTH + 1);

  // Routing
  logic [WR_SRC_COUNT-1:0] b_hit;
  logic r_hit;

  always_comb begin
    for (int s = 0; s < WR_SRC_COUNT; s++) b_hit[s] = bvalid && (bid == source_id(wr_src_t'(s)));
  end

  assign r_hit = rvalid && (rid == ID_RD_CT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= '0;
      r_valid <= 1'b0;
    end else begin
      b_valid <= b_hit;
      r_valid <= r_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid) b_resp <= bresp;
    if (rvalid) begin
      r_data <= rdata;
      r_last <= rlast;
      r_resp <= rresp;
    end
  end

  // Write trackers
  logic [WR_SRC_COUNT-1:0][WR_COUNT_W-1:0] wr_count;
  addr_t [WR_SRC_COUNT-1:SRC_CT] wr_head;
  logic [WR_SRC_COUNT-1:SRC_CT] wr_head_valid;

  for (genvar s = 0; s < WR_SRC_COUNT; s++) begin : g_wr
    if (s == SRC_INGEST0 || s == SRC_INGEST1) begin : g_count

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          wr_count[s] <= '0;
        end else if (wr_accept[s] != b_hit[s]) begin
          wr_count[s] <= wr_accept[s] ? wr_count[s] + WR_COUNT_W'(1) : wr_count[s] - WR_COUNT_W'(1);
        end
      end

      assign wr_room[s] = wr_count[s] < WR_COUNT_W'(INGEST_OUTSTANDING);

    end else begin : g_track

      logic [$clog2(WR_TRACK_DEPTH+1)-1:0] depth;

      lip_fifo #(
          .WIDTH(AXI_ADDR_W),
          .DEPTH(WR_TRACK_DEPTH)
      ) u_addr (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (wr_accept[s]),
          .in_ready (wr_room[s]),
          .in_data  (wr_accept_addr),
          .out_valid(wr_head_valid[s]),
          .out_ready(b_hit[s]),
          .out_data (wr_head[s]),
          .count    (depth)
      );

      assign wr_count[s] = WR_COUNT_W'(depth);

    end
  end

  // Read tracker
  logic rd_pop;
  logic [RD_COUNT_W-1:0] rd_count;
  addr_t rd_head;
  logic rd_head_valid;

  assign rd_pop = r_hit && rlast;

  lip_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(RD_TRACK_DEPTH)
  ) u_rd_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_accept),
      .in_ready (rd_room),
      .in_data  (rd_accept_addr),
      .out_valid(rd_head_valid),
      .out_ready(rd_pop),
      .out_data (rd_head),
      .count    (rd_count)
  );

  // Error event. A failed write and a failed read in the same cycle both
  // belong to the active job, which stops on either, so only the write is
  // reported.
  logic [WR_SRC_COUNT-1:SRC_CT] wr_fail;
  logic rd_fail;
  addr_t wr_fail_addr;

  assign wr_fail = (bresp != RESP_OKAY) ? b_hit[WR_SRC_COUNT-1:SRC_CT] : '0;
  assign rd_fail = r_hit && (rresp != RESP_OKAY);

  always_comb begin
    wr_fail_addr = '0;
    for (int s = int'(SRC_CT); s < WR_SRC_COUNT; s++) begin
      if (wr_fail[s]) wr_fail_addr = wr_head[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= 1'b0;
    end else begin
      err <= (wr_fail != '0) || rd_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fail != '0) begin
      err_write <= 1'b1;
      err_resp  <= bresp;
      err_addr  <= wr_fail_addr;
    end else if (rd_fail) begin
      err_write <= 1'b0;
      err_resp  <= rresp;
      err_addr  <= rd_head;
    end
  end

  // Nothing outstanding
  logic [WR_SRC_COUNT-1:0] wr_empty;

  always_comb begin
    for (int s = 0; s < WR_SRC_COUNT; s++) wr_empty[s] = wr_count[s] == '0;
  end

  assign idle = (wr_empty == '1) && (rd_count == '0) && (b_valid == '0) && !r_valid && !err;

endmodule
