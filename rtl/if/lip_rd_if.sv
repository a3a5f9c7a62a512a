// Read requests of lip_ct into lip_axi
interface lip_rd_if;
  import lip_pkg::*;

  logic ar_valid;
  logic ar_ready;
  addr_t ar_addr;
  axi_len_t ar_len;

  // R is always accepted, space is reserved before the AR is issued
  logic r_valid;
  beat_t r_data;
  logic r_last;
  resp_t r_resp;

  modport src(
      output ar_valid, output ar_addr, output ar_len,
      input ar_ready,
      input r_valid, input r_data, input r_last, input r_resp
  );
  modport axi(
      input ar_valid, input ar_addr, input ar_len,
      output ar_ready,
      output r_valid, output r_data, output r_last, output r_resp
  );
endinterface
