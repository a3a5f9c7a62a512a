// Pass control from lip_seq to every unit, busy back
interface lip_pass_if;
  import lip_pkg::*;

  pass_ctl_t ctl;
  logic [UNIT_COUNT-1:0] busy;

  modport seq(output ctl, input busy);
  modport unit(input ctl);
endinterface
