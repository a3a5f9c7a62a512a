`ifdef LIP_ASAP7
// One ASAP7 register-file macro, chosen by KIND from lip_ram_pkg. The write
// mask is not used, so it is tied to all ones.
module lip_ram_rf_tile #(
    parameter int KIND   = 0,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 7
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  case (KIND)
    0: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end
  endcase

endmodule
`endif
