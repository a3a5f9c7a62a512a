// Digitizer channel: sends pulses with random stalls and tells the model
// about every beat the channel takes
module tb_digitizer (
    input logic clk,
    input logic rst_n,
    input logic enable,
    lip_axis_if.mst axis
);

  import tb_ingest_model_pkg::*;

  ingest_model model = new();
  int stall_pct = 20;
  longint beats_taken;
  longint headers_taken;

  // The channel registers its configuration, so a beat taken in a cycle sees
  // ENABLE as it was set one cycle before, and as 0 in the cycle after reset
  logic enable_q = 1'b0;
  logic enable_before = 1'b0;

  always @(posedge clk) enable_q <= rst_n && enable;

  // A fall reaches the model after the beats taken before it and ahead of
  // those taken in its first cycle
  always @(negedge clk) begin
    if (rst_n && enable_before && !enable_q) model.disable_channel();
    enable_before = enable_q;
  end

  initial begin
    axis.tvalid = 1'b0;
    axis.tdata  = '0;
    axis.tlast  = 1'b0;
  end

  // Beats are driven at the falling edge, where tready is settled, and the
  // transfer happens at the next rising edge if tready was high
  task automatic send_beat(input logic [31:0] data, input logic last);
    bit taken;
    bit enabled;
    if (stall_pct > 0 && $urandom_range(99) < stall_pct) begin
      repeat ($urandom_range(4, 1)) @(negedge clk);
    end
    @(negedge clk);
    axis.tvalid = 1'b1;
    axis.tdata  = data;
    axis.tlast  = last;
    forever begin
      taken = axis.tready && rst_n;
      enabled = enable_q;
      @(posedge clk);
      if (taken) break;
      @(negedge clk);
    end
    axis.tvalid <= 1'b0;
    model.beat(data, last, enabled);
    beats_taken++;
  endtask

  // Requests run in one process, so the beat driver is built once
  typedef struct {
    bit header;
    logic [31:0] count;
    int samples;
    bit last;
  } request_t;

  mailbox #(request_t) requests = new();
  bit request_done;

  initial begin
    request_t request;
    forever begin
      requests.get(request);
      if (request.header) begin
        send_beat(request.count, request.last && request.samples == 0);
        headers_taken++;
      end
      for (int i = 0; i < request.samples; i++) begin
        send_beat($urandom(), request.last && i == request.samples - 1);
      end
      request_done = 1;
    end
  end

  task automatic run(input bit header, input logic [31:0] count, input int samples, input bit last);
    request_done = 0;
    requests.put('{header: header, count: count, samples: samples, last: last});
    wait (request_done);
  endtask

  // A pulse of the given count with samples samples
  task automatic send_pulse(input logic [31:0] count, input int samples);
    run(1'b1, count, samples, 1'b1);
  endtask

  // Part of a pulse, for stops in the middle of one
  task automatic send_partial(input logic [31:0] count, input int samples);
    run(1'b1, count, samples, 1'b0);
  endtask

  task automatic send_samples(input int samples, input bit last);
    run(1'b0, '0, samples, last);
  endtask

endmodule
