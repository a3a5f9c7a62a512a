// Raw int16 sample tap from lip_ct to lip_dce
interface lip_raw_if;
  logic valid;
  logic [31:0] data;
  logic [31:0] data_odd;
  logic last;
  logic eop;

  modport src(output valid, output data, output data_odd, output last, output eop);
  modport snk(input valid, input data, input data_odd, input last, input eop);
endinterface
