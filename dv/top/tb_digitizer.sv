// Digitizer channel model, one AXI4-Stream packet per pulse
module tb_digitizer
  import tb_pkg::*;
(
    input  logic        clk,
    output logic        tvalid,
    output logic [31:0] tdata,
    output logic        tlast,
    input  logic        tready
);

  tb_pulse pulses[$];
  int stall_pct = 0;
  bit busy = 0;
  bit stalling = 0;
  longint beats_sent;
  longint pulses_sent;
  longint first_cycle;
  longint last_cycle;
  longint cycle;

  function automatic void send(tb_pulse pulse);
    pulses.push_back(pulse);
  endfunction

  function automatic bit idle();
    return pulses.size() == 0 && !busy;
  endfunction

  function automatic void flush();
    pulses.delete();
  endfunction

  always @(posedge clk) cycle++;

  // Present one beat and hold it until tready
  task automatic beat(logic [31:0] data, logic last, int gap_pct);
    while (gap_pct > 0 && $urandom_range(
        99
    ) < gap_pct) begin
      tvalid <= 1'b0;
      @(posedge clk);
    end
    tvalid <= 1'b1;
    tdata  <= data;
    tlast  <= last;
    @(posedge clk);
    while (!tready) @(posedge clk);
    beats_sent++;
  endtask

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tlast  = 1'b0;
    forever begin
      tb_pulse pulse;
      int gap_pct;

      while (pulses.size() == 0) begin
        tvalid <= 1'b0;
        @(posedge clk);
      end
      pulse = pulses.pop_front();
      busy  = 1;
      if (pulses_sent == 0) first_cycle = cycle;
      gap_pct = pulse.stall_pct > stall_pct ? pulse.stall_pct : stall_pct;

      if (pulse.header) beat(pulse.count, pulse.length == 0, gap_pct);
      for (int index = 0; index < pulse.length; index++) begin
        if (index == pulse.stall_at) begin
          tvalid   <= 1'b0;
          stalling = 1;
          repeat (pulse.stall_cycles) @(posedge clk);
          stalling = 0;
        end
        beat(pulse.sample(index), index == pulse.length - 1, gap_pct);
      end

      pulses_sent++;
      last_cycle = cycle;
      busy = pulses.size() != 0;
    end
  end

endmodule
