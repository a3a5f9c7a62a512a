// Cover points of the output formatter, one per look count and axis
module lip_out_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       power_take,
    input logic       u16,
    input logic [3:0] looks_rg,
    input logic [3:0] looks_az
);

  out_power_fp32: cover property (@(posedge clk) disable iff (!rst_n) power_take && !u16);
  out_power_u16: cover property (@(posedge clk) disable iff (!rst_n) power_take && u16);

  out_range_looks_1: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd1);
  out_range_looks_2: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd2);
  out_range_looks_3: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd3);
  out_range_looks_4: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd4);
  out_range_looks_5: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd5);
  out_range_looks_6: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd6);
  out_range_looks_7: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd7);
  out_range_looks_8: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_rg == 4'd8);
  out_azimuth_looks_1: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd1);
  out_azimuth_looks_2: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd2);
  out_azimuth_looks_3: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd3);
  out_azimuth_looks_4: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd4);
  out_azimuth_looks_5: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd5);
  out_azimuth_looks_6: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd6);
  out_azimuth_looks_7: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd7);
  out_azimuth_looks_8: cover property (@(posedge clk) disable iff (!rst_n)
      power_take && looks_az == 4'd8);

endmodule

bind lip_out lip_out_cov u_out_cov (
    .clk(clk),
    .rst_n(rst_n),
    .power_take(take && power),
    .u16(u16),
    .looks_rg(looks_rg),
    .looks_az(looks_az)
);
