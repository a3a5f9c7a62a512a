// Write requests of one memory source into lip_axi
interface lip_wr_if;
  import lip_pkg::*;

  logic aw_valid;
  logic aw_ready;
  addr_t aw_addr;
  axi_len_t aw_len;

  logic w_valid;
  logic w_ready;
  beat_t w_data;
  strb_t w_strb;
  logic w_last;

  // B is always accepted by the source
  logic b_valid;
  resp_t b_resp;

  modport src(
      output aw_valid, output aw_addr, output aw_len,
      input aw_ready,
      output w_valid, output w_data, output w_strb, output w_last,
      input w_ready,
      input b_valid, input b_resp
  );
  modport axi(
      input aw_valid, input aw_addr, input aw_len,
      output aw_ready,
      input w_valid, input w_data, input w_strb, input w_last,
      output w_ready,
      output b_valid, output b_resp
  );
endinterface
