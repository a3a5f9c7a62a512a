// Write address arbiter. Both ingest channels rank above the processing
// sources, so ingest wins every arbitration it enters. Round robin shares
// the grant within each group. req must already be masked with every
// condition for acceptance, and the grant is the source's aw_ready.
module lip_axi_arb
  import lip_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [WR_SRC_COUNT-1:0] req,
    output logic [WR_SRC_COUNT-1:0] grant
);

  localparam int PROC_FIRST = int'(SRC_CT);
  localparam int PROC_COUNT = WR_SRC_COUNT - PROC_FIRST;

  logic ingest_next;
  logic [PROC_COUNT-1:0] proc_last;
  logic [1:0] ingest_req;
  logic [PROC_COUNT-1:0] proc_req;
  logic [PROC_COUNT-1:0] proc_grant;

  assign ingest_req = {req[SRC_INGEST1], req[SRC_INGEST0]};
  assign proc_req   = req[WR_SRC_COUNT-1:PROC_FIRST];

  // Processing sources, first requester after the last one served
  always_comb begin
    proc_grant = '0;
    for (int offset = PROC_COUNT; offset >= 1; offset--) begin
      for (int last = 0; last < PROC_COUNT; last++) begin
        if (proc_last[last] && proc_req[(last+offset)%PROC_COUNT]) begin
          proc_grant = '0;
          proc_grant[(last+offset)%PROC_COUNT] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant = '0;
    if (ingest_req != '0) begin
      if (ingest_req == 2'b11) begin
        grant[SRC_INGEST1] = ingest_next;
        grant[SRC_INGEST0] = !ingest_next;
      end else begin
        grant[SRC_INGEST1] = ingest_req[1];
        grant[SRC_INGEST0] = ingest_req[0];
      end
    end else begin
      grant[WR_SRC_COUNT-1:PROC_FIRST] = proc_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingest_next <= 1'b0;
      proc_last   <= PROC_COUNT'(1) << (PROC_COUNT - 1);
    end else begin
      if (grant[SRC_INGEST0] || grant[SRC_INGEST1]) ingest_next <= grant[SRC_INGEST0];
      if (proc_grant != '0 && ingest_req == '0) proc_last <= proc_grant;
    end
  end

endmodule
