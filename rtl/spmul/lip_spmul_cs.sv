// Window store and the three S2 multiply lanes of the CS build. Pass T writes
// the range window into the low half of the store and the azimuth window into
// the high half. The halves are separate one-port RAMs, so pass T needs no
// write mask and S2 reads both windows in the same cycle. Pass S2 runs the
// Φ1, Φ2 and Φ3 lanes side by side at one sample per cycle each.
module lip_spmul_cs
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
    input  logic             in_valid,
    output logic             in_ready,
    input  cplx_t            in_data,
    input  logic             in_last,
    input  logic             in_eop,
    input  tag_t             in_tag,
    output logic             out_valid,
    input  logic             out_ready,
    output cplx_t            out_data,
    output logic             out_last,
    output logic             out_eop,
    output tag_t             out_tag,
           lip_stream_if.snk in2,
           lip_stream_if.src out2,
           lip_stream_if.snk in3,
           lip_stream_if.src out3,
           lip_phasor_if.snk phasor1,
           lip_phasor_if.snk phasor2,
           lip_phasor_if.snk phasor3
);

  localparam int DEPTH = 1 << LOG2_N;

  // Pass control
  logic start_q;
  logic flush;
  logic active;
  pass_t pass_type;
  logic table_pass;
  logic multiply_pass;
  logic table_fire;
  logic done;
  logic [2:0] lane_end;
  logic [2:0] lane_ended;

  // S2 ends when every lane has passed its last beat
  assign lane_end[0] = out_valid && out_ready && out_eop;
  assign lane_end[1] = out2.valid && out2.ready && out2.eop;
  assign lane_end[2] = out3.valid && out3.ready && out3.eop;
  assign done = (table_pass && table_fire && in_eop) ||
      (multiply_pass && &(lane_ended | lane_end));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start_q) lane_ended <= '0;
    else if (multiply_pass) lane_ended <= lane_ended | lane_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      flush <= 1'b0;
      busy <= 1'b0;
    end else begin
      start_q <= pass.ctl.start;
      flush   <= pass.ctl.stop;
      if (pass.ctl.stop) busy <= 1'b0;
      else if (pass.ctl.start) busy <= pass.ctl.pass inside {PASS_T, PASS_S2};
      else if (done) busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      pass_type <= PASS_NONE;
    end else if (pass.ctl.stop || flush) begin
      active <= 1'b0;
    end else if (start_q) begin
      pass_type <= pass.ctl.pass;
      active <= pass.ctl.pass inside {PASS_T, PASS_S2};
    end else if (done) begin
      active <= 1'b0;
    end
  end

  assign table_pass = active && pass_type == PASS_T;
  assign multiply_pass = active && pass_type == PASS_S2;

  // Pass T writes
  logic table_line;
  logic [LOG2_N-1:0] table_index;

  assign table_fire = table_pass && in_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start_q) begin
      table_line  <= 1'b0;
      table_index <= '0;
    end else if (table_fire) begin
      table_index <= in_last ? '0 : table_index + 1'b1;
      if (in_last) table_line <= 1'b1;
    end
  end

  // Lanes
  logic lane1_in_ready;
  logic [1:0] window_read;
  index_t window_addr[2];
  cplx_t window_word[2];

  lip_spmul_lane #(
      .WINDOW(1'b0)
  ) u_lane1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .enable      (multiply_pass),
      .use_phasor  (1'b1),
      .in_valid    (in_valid),
      .in_ready    (lane1_in_ready),
      .in_data     (in_data),
      .in_last     (in_last),
      .in_eop      (in_eop),
      .in_tag      (in_tag),
      .phasor_valid(phasor1.valid),
      .phasor_ready(phasor1.ready),
      .phasor      (phasor1.phasor[0]),
      .phasor_last (phasor1.last),
      .phasor_tag  (phasor1.tag),
      .store_word  ('0),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .out_last    (out_last),
      .out_eop     (out_eop),
      .out_tag     (out_tag)
  );

  lip_spmul_lane #(
      .WINDOW(1'b1)
  ) u_lane2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .enable      (multiply_pass),
      .use_phasor  (1'b1),
      .in_valid    (in2.valid),
      .in_ready    (in2.ready),
      .in_data     (in2.data[0]),
      .in_last     (in2.last),
      .in_eop      (in2.eop),
      .in_tag      (in2.tag),
      .phasor_valid(phasor2.valid),
      .phasor_ready(phasor2.ready),
      .phasor      (phasor2.phasor[0]),
      .phasor_last (phasor2.last),
      .phasor_tag  (phasor2.tag),
      .store_word  (window_word[0]),
      .out_valid   (out2.valid),
      .out_ready   (out2.ready),
      .out_data    (out2.data[0]),
      .out_last    (out2.last),
      .out_eop     (out2.eop),
      .out_tag     (out2.tag)
  );

  lip_spmul_lane #(
      .WINDOW(1'b1)
  ) u_lane3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .enable      (multiply_pass),
      .use_phasor  (1'b1),
      .in_valid    (in3.valid),
      .in_ready    (in3.ready),
      .in_data     (in3.data[0]),
      .in_last     (in3.last),
      .in_eop      (in3.eop),
      .in_tag      (in3.tag),
      .phasor_valid(phasor3.valid),
      .phasor_ready(phasor3.ready),
      .phasor      (phasor3.phasor[0]),
      .phasor_last (phasor3.last),
      .phasor_tag  (phasor3.tag),
      .store_word  (window_word[1]),
      .out_valid   (out3.valid),
      .out_ready   (out3.ready),
      .out_data    (out3.data[0]),
      .out_last    (out3.last),
      .out_eop     (out3.eop),
      .out_tag     (out3.tag)
  );

  assign in_ready = table_pass || lane1_in_ready;

  // Store halves: range window low, azimuth window high. The Φ2 and Φ3 lanes
  // read their half in the cycle a beat enters.
  assign window_read[0] = in2.valid && in2.ready;
  assign window_read[1] = in3.valid && in3.ready;
  assign window_addr[0] = phasor2.win_idx[0];
  assign window_addr[1] = phasor3.win_idx[0];

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic ram_en;
    logic ram_we;
    logic [LOG2_N-1:0] ram_addr;
    fp32_t window_value;

    assign ram_we = table_fire && table_line == 1'(half);
    assign ram_en = ram_we || window_read[half];
    assign ram_addr = ram_we ? table_index : window_addr[half][LOG2_N-1:0];

    lip_ram_sp #(
        .WIDTH(FP_W),
        .DEPTH(DEPTH)
    ) u_store (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(in_data.re),
        .rdata(window_value)
    );

    assign window_word[half] = '{re: window_value, im: FP_ZERO};
  end

endmodule
