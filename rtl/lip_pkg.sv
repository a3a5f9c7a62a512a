// Shared types, widths and constants of Lippe-IFP
package lip_pkg;

  // Builds
  localparam int BUILD_RD = 0;
  localparam int BUILD_CS = 1;

  // Identification
  localparam logic [31:0] LIP_ID = 32'h4C49_5046;
  localparam logic [31:0] LIP_VERSION = 32'h0001_0000;

  // binary32 and complex samples, real part in the low word
  localparam int FP_W = 32;
  typedef logic [FP_W-1:0] fp32_t;
  typedef struct packed {
    fp32_t im;
    fp32_t re;
  } cplx_t;
  localparam int CPLX_W = 2 * FP_W;

  localparam fp32_t FP_ZERO = 32'h0000_0000;
  localparam fp32_t FP_ONE = 32'h3F80_0000;
  localparam fp32_t FP_QNAN = 32'h7FC0_0000;

  // Operator latencies in cycles
  localparam int FP_ADD_LAT = 4;
  localparam int FP_MUL_LAT = 4;
  localparam int CMUL_LAT = FP_MUL_LAT + FP_ADD_LAT;
  localparam int I2F_LAT = 2;
  localparam int RAM_RD_LAT = 2;

  // Line and segment sizes
  localparam int LOG2_N_MIN = 8;
  localparam int LOG2_N_MAX = 14;
  localparam int N_MAX = 1 << LOG2_N_MAX;
  typedef logic [3:0] log2n_t;
  typedef logic [LOG2_N_MAX:0] count_t;
  typedef logic [LOG2_N_MAX-1:0] index_t;

  // Line tag carried with every stream sample
  localparam int TAG_W = 8;
  typedef logic [TAG_W-1:0] tag_t;

  // Memory port
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_LEN_W-1:0] axi_len_t;
  typedef logic [1:0] resp_t;
  localparam resp_t RESP_OKAY = 2'd0;
  localparam resp_t RESP_EXOKAY = 2'd1;
  localparam resp_t RESP_SLVERR = 2'd2;
  localparam resp_t RESP_DECERR = 2'd3;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  // Memory sources and their AXI IDs
  typedef enum logic [2:0] {
    SRC_INGEST0 = 3'd0,
    SRC_INGEST1 = 3'd1,
    SRC_CT = 3'd2,
    SRC_OUT = 3'd3,
    SRC_DCE = 3'd4
  } wr_src_t;
  localparam int WR_SRC_COUNT = 5;
  localparam axi_id_t ID_RD_CT = 4'd0;
  localparam axi_id_t ID_WR_INGEST0 = 4'd0;
  localparam axi_id_t ID_WR_INGEST1 = 4'd1;
  localparam axi_id_t ID_WR_CT = 4'd2;
  localparam axi_id_t ID_WR_OUT = 4'd3;
  localparam axi_id_t ID_WR_DCE = 4'd4;

  // Pass types
  typedef enum logic [3:0] {
    PASS_NONE = 4'd0,
    PASS_R = 4'd1,
    PASS_A = 4'd2,
    PASS_W = 4'd3,
    PASS_B = 4'd4,
    PASS_C = 4'd5,
    PASS_D = 4'd6,
    PASS_T = 4'd7,
    PASS_S1 = 4'd8,
    PASS_S2 = 4'd9,
    PASS_S3 = 4'd10
  } pass_t;

  // Units that report busy to the sequencer
  typedef enum int {
    UNIT_CT = 0,
    UNIT_FFT0 = 1,
    UNIT_FFT1 = 2,
    UNIT_SPMUL = 3,
    UNIT_PHGEN = 4,
    UNIT_OUT = 5,
    UNIT_RCMC = 6,
    UNIT_DCE = 7
  } unit_t;
  localparam int UNIT_COUNT = 8;

  // Job modes and output formats
  typedef enum logic {
    MODE_RD = 1'b0,
    MODE_CS = 1'b1
  } job_mode_t;

  typedef enum logic [1:0] {
    FMT_SLC = 2'd0,
    FMT_POWER_FP32 = 2'd1,
    FMT_POWER_U16 = 2'd2
  } out_fmt_t;

  // Geometry words, meaning given in doc/arithmetic.rst
  localparam int GEO_WORDS = 32;

  // Active job parameters, as validated and held in a queue slot
  typedef struct packed {
    logic [15:0] tag;
    logic channel;
    job_mode_t mode;
    logic replica;
    logic hold_raw;
    out_fmt_t out_fmt;
    logic [2:0] looks_rg_m1;
    logic [2:0] looks_az_m1;
    log2n_t log2_nr;
    log2n_t log2_np;
    logic [LOG2_N_MAX:0] chirp_len;
    logic [LOG2_N_MAX:0] aperture;
    index_t az_start;
    logic [31:0] p0;
    addr_t work_base;
    addr_t out_base;
    logic [31:0] out_stride;
    addr_t rtable_base;
    addr_t atable_base;
    addr_t dce_base;
    addr_t aux_base;
    fp32_t out_scale;
    logic [GEO_WORDS-1:0][31:0] geo;
  } job_prm_t;

  // Staging fields that SUBMIT and UPDATE check in lip_seq. The rest of the
  // staging bank reaches lip_seq only as rows of the slot copy.
  typedef struct packed {
    logic [15:0] tag;
    logic channel;
    job_mode_t mode;
    out_fmt_t out_fmt;
    logic [2:0] looks_rg_m1;
    logic [2:0] looks_az_m1;
    log2n_t log2_nr;
    log2n_t log2_np;
    logic [LOG2_N_MAX:0] chirp_len;
    logic [LOG2_N_MAX:0] aperture;
    index_t az_start;
    logic [31:0] p0;
    logic [31:0] out_stride;
    logic [5:0] base_low;
  } job_stage_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic job_stage_t stage_view(job_prm_t prm);
    job_stage_t view;
    view.tag = prm.tag;
    view.channel = prm.channel;
    view.mode = prm.mode;
    view.out_fmt = prm.out_fmt;
    view.looks_rg_m1 = prm.looks_rg_m1;
    view.looks_az_m1 = prm.looks_az_m1;
    view.log2_nr = prm.log2_nr;
    view.log2_np = prm.log2_np;
    view.chirp_len = prm.chirp_len;
    view.aperture = prm.aperture;
    view.az_start = prm.az_start;
    view.p0 = prm.p0;
    view.out_stride = prm.out_stride;
    view.base_low = prm.work_base[5:0] | prm.out_base[5:0] | prm.rtable_base[5:0] |
        prm.atable_base[5:0] | prm.dce_base[5:0] | prm.aux_base[5:0];
    return view;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Per-channel ingest configuration, from registers
  typedef struct packed {
    logic enable;
    log2n_t log2_nr;
    logic [4:0] log2_slots;
    addr_t ring_base;
    addr_t status_base;
    logic [31:0] gap_limit;
    logic [31:0] dup_window;
  } ingest_cfg_t;

  // Per-channel ingest counters and captures, to registers
  typedef struct packed {
    logic [63:0] pulses;
    logic [63:0] samples;
    logic [31:0] gap_events;
    logic [31:0] gap_pulses;
    logic [31:0] first_missing;
    logic [31:0] duplicates;
    logic [31:0] resyncs;
    logic [31:0] short_pulses;
    logic [31:0] long_pulses;
    logic [31:0] overflows;
    logic [31:0] write_errors;
    logic [31:0] last_count;
    logic last_valid;
    logic [63:0] sum_i;
    logic [63:0] sum_q;
    logic [63:0] power;
  } ingest_stat_t;

  // Per-channel ingest events, one-cycle pulses
  typedef struct packed {
    logic gap;
    logic resync;
    logic overflow;
    logic write_error;
  } ingest_evt_t;

  // Slot status word flags
  localparam int SLOT_FLAG_ZERO_FILLED = 0;
  localparam int SLOT_FLAG_PADDED = 1;
  localparam int SLOT_FLAG_TRUNCATED = 2;
  localparam int SLOT_FLAG_WRITE_ERROR = 3;

  // Submission and update reason codes
  typedef enum logic [3:0] {
    RSN_OK = 4'd0,
    RSN_QUEUE_FULL = 4'd1,
    RSN_BAD_SIZE = 4'd2,
    RSN_BAD_CHIRP = 4'd3,
    RSN_BAD_APERTURE = 4'd4,
    RSN_BAD_ALIGN = 4'd5,
    RSN_BAD_LOOKS = 4'd6,
    RSN_MODE_ABSENT = 4'd7,
    RSN_RELEASED = 4'd8,
    RSN_NR_MISMATCH = 4'd9,
    RSN_BAD_TRIM = 4'd10,
    RSN_BAD_FORMAT = 4'd11,
    RSN_NO_JOB = 4'd12,
    RSN_RECORD_FULL = 4'd13
  } reason_t;

  // Job completion status
  typedef struct packed {
    logic out_sat;
    logic [1:0] err_resp;
    logic nonfinite;
    logic shift_sat;
    logic slot_bad;
    logic write_err;
    logic read_err;
    logic aborted;
  } job_status_t;

  typedef struct packed {
    logic [15:0] tag;
    logic [2:0] slot;
    logic channel;
    job_status_t status;
    addr_t err_addr;
    logic [31:0] slot_bad_count;
    logic [31:0] nonfinite_count;
  } job_record_t;

  // Queue and completion records
  localparam int QUEUE_DEPTH = 8;
  localparam int DONE_DEPTH = 16;
  typedef logic [2:0] slot_t;
  typedef logic [4:0] rec_count_t;

  // Parameter set of a queue slot as rows of the slot RAM. Row 0 holds the
  // fields that steer the queue and the pass program, and rows 1 to 17 hold
  // exactly what UPDATE copies (AZ_START, then the geometry words).
  localparam int PRM_ROW_W = 64;
  localparam int PRM_ROWS = 26;
  localparam int PRM_UPDATE_FIRST = 1;
  localparam int PRM_UPDATE_ROWS = 17;
  localparam int PRM_ROW_BITS = 5;
  typedef logic [PRM_ROW_W-1:0] prm_row_t;
  typedef logic [PRM_ROW_BITS-1:0] prm_row_idx_t;

  localparam prm_row_idx_t GEO_ROW = prm_row_idx_t'(PRM_UPDATE_FIRST + 1);

  function automatic prm_row_t prm_row(job_prm_t prm, prm_row_idx_t row);
    prm_row_t data;
    logic [3:0] geo_pair;
    data = '0;
    geo_pair = 4'(row - GEO_ROW);
    if (row >= GEO_ROW && row < GEO_ROW + prm_row_idx_t'(GEO_WORDS / 2)) begin
      for (int pair = 0; pair < GEO_WORDS / 2; pair++) begin
        if (geo_pair == 4'(pair)) data = {prm.geo[2*pair+1], prm.geo[2*pair]};
      end
    end else begin
      case (row)
        5'd0:
        data[58:0] = {
          prm.log2_nr, prm.log2_np, prm.p0, prm.hold_raw, prm.mode, prm.channel, prm.tag
        };
        5'd1: data[LOG2_N_MAX-1:0] = prm.az_start;
        5'd18:
        data[38:0] = {
          prm.chirp_len, prm.aperture, prm.looks_az_m1, prm.looks_rg_m1, prm.out_fmt, prm.replica
        };
        5'd19: data = {prm.out_stride, prm.out_scale};
        5'd20: data[AXI_ADDR_W-1:0] = prm.work_base;
        5'd21: data[AXI_ADDR_W-1:0] = prm.out_base;
        5'd22: data[AXI_ADDR_W-1:0] = prm.rtable_base;
        5'd23: data[AXI_ADDR_W-1:0] = prm.atable_base;
        5'd24: data[AXI_ADDR_W-1:0] = prm.dce_base;
        5'd25: data[AXI_ADDR_W-1:0] = prm.aux_base;
        default: data = '0;
      endcase
    end
    return data;
  endfunction

  function automatic job_prm_t prm_row_write(job_prm_t prm, prm_row_idx_t row, prm_row_t data);
    job_prm_t result;
    logic [3:0] geo_pair;
    result = prm;
    geo_pair = 4'(row - GEO_ROW);
    if (row >= GEO_ROW && row < GEO_ROW + prm_row_idx_t'(GEO_WORDS / 2)) begin
      for (int pair = 0; pair < GEO_WORDS / 2; pair++) begin
        if (geo_pair == 4'(pair)) begin
          result.geo[2*pair+1] = data[63:32];
          result.geo[2*pair] = data[31:0];
        end
      end
    end else begin
      case (row)
        5'd0: begin
          result.tag = data[15:0];
          result.channel = data[16];
          result.mode = job_mode_t'(data[17]);
          result.hold_raw = data[18];
          result.p0 = data[50:19];
          result.log2_np = data[54:51];
          result.log2_nr = data[58:55];
        end
        5'd1: result.az_start = data[LOG2_N_MAX-1:0];
        5'd18: begin
          result.replica = data[0];
          result.out_fmt = out_fmt_t'(data[2:1]);
          result.looks_rg_m1 = data[5:3];
          result.looks_az_m1 = data[8:6];
          result.aperture = data[23:9];
          result.chirp_len = data[38:24];
        end
        5'd19: {result.out_stride, result.out_scale} = data;
        5'd20: result.work_base = data[AXI_ADDR_W-1:0];
        5'd21: result.out_base = data[AXI_ADDR_W-1:0];
        5'd22: result.rtable_base = data[AXI_ADDR_W-1:0];
        5'd23: result.atable_base = data[AXI_ADDR_W-1:0];
        5'd24: result.dce_base = data[AXI_ADDR_W-1:0];
        5'd25: result.aux_base = data[AXI_ADDR_W-1:0];
        default: ;
      endcase
    end
    return result;
  endfunction

  // Pass control broadcast by the sequencer
  typedef struct packed {
    logic start;
    logic stop;
    pass_t pass;
    slot_t slot;
    job_prm_t prm;
    ingest_cfg_t ring;
  } pass_ctl_t;

  // FFT configuration for one pass
  typedef struct packed {
    log2n_t log2_n;
    logic inverse;
  } fft_cfg_t;

endpackage
