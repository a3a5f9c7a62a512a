// Memory port helpers shared by the lip_axi modules
package lip_axi_pkg;

  import lip_pkg::*;

  function automatic axi_id_t source_id(wr_src_t src);
    case (src)
      SRC_INGEST0: return ID_WR_INGEST0;
      SRC_INGEST1: return ID_WR_INGEST1;
      SRC_CT: return ID_WR_CT;
      SRC_OUT: return ID_WR_OUT;
      default: return ID_WR_DCE;
    endcase
  endfunction

endpackage
