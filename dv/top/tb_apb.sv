// APB4 master for the firmware driver
module tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  longint accesses;
  longint wait_states;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Setup phase in the current cycle, access phase in the next
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : 32'h0;
    pstrb <= write ? strobe : 4'h0;
    pprot <= 3'($urandom_range(7));
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) begin
      wait_states++;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    accesses++;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

endmodule
