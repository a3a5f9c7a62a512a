// Per-line RCMC shift from the geometry engine to lip_rcmc
interface lip_shift_if;
  import lip_pkg::*;

  logic valid;
  logic ready;
  logic [95:0] start;
  logic [63:0] slope;
  tag_t tag;

  modport src(output valid, output start, output slope, output tag, input ready);
  modport snk(input valid, input start, input slope, input tag, output ready);
endinterface
