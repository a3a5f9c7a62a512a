// Pass C phasors and window indices from lip_phgen to lip_spmul
interface lip_phasor_if;
  import lip_pkg::*;

  logic valid;
  logic ready;
  cplx_t [1:0] phasor;
  index_t [1:0] win_idx;
  logic last;
  tag_t tag;

  modport src(output valid, output phasor, output win_idx, output last, output tag, input ready);
  modport snk(input valid, input phasor, input win_idx, input last, input tag, output ready);
endinterface
