// Digitizer stream
interface lip_axis_if;
  logic tvalid;
  logic tready;
  logic [31:0] tdata;
  logic tlast;

  modport mst(output tvalid, output tdata, output tlast, input tready);
  modport slv(input tvalid, input tdata, input tlast, output tready);
endinterface
