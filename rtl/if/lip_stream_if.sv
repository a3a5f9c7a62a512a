// Sample stream between datapath units
interface lip_stream_if #(
    parameter int LANES = 1
);
  import lip_pkg::*;

  logic valid;
  logic ready;
  cplx_t [LANES-1:0] data;
  logic last;
  logic eop;
  tag_t tag;

  modport src(output valid, output data, output last, output eop, output tag, input ready);
  modport snk(input valid, input data, input last, input eop, input tag, output ready);
  modport mon(input valid, input data, input last, input eop, input tag, input ready);
endinterface
