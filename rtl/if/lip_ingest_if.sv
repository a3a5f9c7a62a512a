// Ingest configuration, status and ring bookkeeping
interface lip_ingest_if;
  import lip_pkg::*;

  ingest_cfg_t [1:0] cfg;
  ingest_stat_t [1:0] stat;
  ingest_evt_t [1:0] evt;
  logic [1:0][31:0] release_pt;
  logic [1:0] done_valid;
  logic [1:0][31:0] done_count;

  // Last pulse of every job whose raw pass is pending, per queue slot
  logic [QUEUE_DEPTH-1:0] pend_valid;
  logic [QUEUE_DEPTH-1:0] pend_channel;
  logic [QUEUE_DEPTH-1:0][31:0] pend_last;

  modport csr(output cfg, input stat, input evt);
  modport seq(
      input cfg,
      input done_valid,
      input done_count,
      output release_pt,
      output pend_valid,
      output pend_channel,
      output pend_last
  );
  modport ingest(
      input cfg,
      input release_pt,
      input pend_valid,
      input pend_channel,
      input pend_last,
      output stat,
      output evt,
      output done_valid,
      output done_count
  );
endinterface
