// Register file on the APB4 port. Reads come from a mux of the current
// register images, and writes merge the strobed bytes into the same image.
// Commands reach lip_seq as registered pulses. An access completes in its
// first access cycle, except the one after a SUBMIT or UPDATE, which waits
// while lip_seq copies the staging bank into a queue slot row by row.
module lip_csr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_apb_if.slv    apb,
    lip_job_if.csr    job,
    lip_ingest_if.csr ingest,

    output logic quiesce,
    input  logic axi_idle,
    output logic irq
);

  // Global registers
  localparam logic [5:0] G_ID = 6'h00;
  localparam logic [5:0] G_VERSION = 6'h04;
  localparam logic [5:0] G_BUILD = 6'h08;
  localparam logic [5:0] G_CTRL = 6'h0C;
  localparam logic [5:0] G_CMD = 6'h10;
  localparam logic [5:0] G_STATUS = 6'h14;
  localparam logic [5:0] G_SUBMIT_RESULT = 6'h18;
  localparam logic [5:0] G_UPDATE_SLOT = 6'h1C;
  localparam logic [5:0] G_UPDATE_RESULT = 6'h20;
  localparam logic [5:0] G_IRQ_STATUS = 6'h24;
  localparam logic [5:0] G_IRQ_ENABLE = 6'h28;
  localparam logic [5:0] G_CH0_RELEASE = 6'h30;
  localparam logic [5:0] G_CH1_RELEASE = 6'h34;

  // Channel registers, 0x040 and 0x060
  localparam logic [4:0] C_CTRL = 5'h00;
  localparam logic [4:0] C_CFG = 5'h04;
  localparam logic [4:0] C_RING_LO = 5'h08;
  localparam logic [4:0] C_RING_HI = 5'h0C;
  localparam logic [4:0] C_STATUS_LO = 5'h10;
  localparam logic [4:0] C_STATUS_HI = 5'h14;
  localparam logic [4:0] C_GAP_LIMIT = 5'h18;
  localparam logic [4:0] C_DUP_WINDOW = 5'h1C;

  // Completion record, 0x080
  localparam logic [4:0] R_TAG = 5'h00;
  localparam logic [4:0] R_STATUS = 5'h04;
  localparam logic [4:0] R_ADDR_LO = 5'h08;
  localparam logic [4:0] R_ADDR_HI = 5'h0C;
  localparam logic [4:0] R_SLOT_BAD = 5'h10;
  localparam logic [4:0] R_NONFINITE = 5'h14;
  localparam logic [4:0] R_POP = 5'h18;

  // Staging bank, 0x100
  localparam logic [7:0] J_CTRL = 8'h00;
  localparam logic [7:0] J_SIZE = 8'h04;
  localparam logic [7:0] J_CHIRP_LEN = 8'h08;
  localparam logic [7:0] J_APERTURE = 8'h0C;
  localparam logic [7:0] J_AZ_START = 8'h10;
  localparam logic [7:0] J_P0 = 8'h14;
  localparam logic [7:0] J_WORK_LO = 8'h18;
  localparam logic [7:0] J_WORK_HI = 8'h1C;
  localparam logic [7:0] J_OUT_LO = 8'h20;
  localparam logic [7:0] J_OUT_HI = 8'h24;
  localparam logic [7:0] J_OUT_STRIDE = 8'h28;
  localparam logic [7:0] J_RTABLE_LO = 8'h2C;
  localparam logic [7:0] J_RTABLE_HI = 8'h30;
  localparam logic [7:0] J_ATABLE_LO = 8'h34;
  localparam logic [7:0] J_ATABLE_HI = 8'h38;
  localparam logic [7:0] J_DCE_LO = 8'h3C;
  localparam logic [7:0] J_DCE_HI = 8'h40;
  localparam logic [7:0] J_OUT_SCALE = 8'h44;
  localparam logic [7:0] J_AUX_LO = 8'h48;
  localparam logic [7:0] J_AUX_HI = 8'h4C;

  // Ingest statistics, 0x200 and 0x280
  localparam logic [6:0] S_PULSES_LO = 7'h00;
  localparam logic [6:0] S_PULSES_HI = 7'h04;
  localparam logic [6:0] S_SAMPLES_LO = 7'h08;
  localparam logic [6:0] S_SAMPLES_HI = 7'h0C;
  localparam logic [6:0] S_GAP_EVENTS = 7'h10;
  localparam logic [6:0] S_GAP_PULSES = 7'h14;
  localparam logic [6:0] S_GAP_FIRST = 7'h18;
  localparam logic [6:0] S_DUPLICATES = 7'h1C;
  localparam logic [6:0] S_RESYNCS = 7'h20;
  localparam logic [6:0] S_SHORT = 7'h24;
  localparam logic [6:0] S_LONG = 7'h28;
  localparam logic [6:0] S_OVERFLOWS = 7'h2C;
  localparam logic [6:0] S_WRITE_ERRORS = 7'h30;
  localparam logic [6:0] S_LAST_COUNT = 7'h34;
  localparam logic [6:0] S_LAST_VALID = 7'h38;
  localparam logic [6:0] S_SUM_I_LO = 7'h40;
  localparam logic [6:0] S_SUM_I_HI = 7'h44;
  localparam logic [6:0] S_SUM_Q_LO = 7'h48;
  localparam logic [6:0] S_SUM_Q_HI = 7'h4C;
  localparam logic [6:0] S_POWER_LO = 7'h50;
  localparam logic [6:0] S_POWER_HI = 7'h54;

  // IRQ_STATUS bits
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ERROR = 1;
  localparam int IRQ_HOLD = 2;
  localparam int IRQ_OVERFLOW = 4;
  localparam int IRQ_RESYNC = 6;
  localparam int IRQ_GAP = 8;
  localparam int IRQ_WRERR = 10;
  localparam int IRQ_QUIESCED = 12;
  localparam int IRQ_CFG_REJECT = 13;
  localparam int IRQ_W = 14;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 14'h3FF7;

  localparam logic [31:0] GAP_LIMIT_RESET = 32'd64;
  localparam logic [31:0] DUP_WINDOW_RESET = 32'd16;

  // Wide counters read as LO then HI
  localparam int WIDE_PULSES = 0;
  localparam int WIDE_SAMPLES = 1;
  localparam int WIDE_SUM_I = 2;
  localparam int WIDE_SUM_Q = 3;
  localparam int WIDE_POWER = 4;
  localparam int WIDE_COUNT = 5;

  typedef logic [AXI_ADDR_W-1:6] base_t;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // Registers
  logic ctrl_quiesce;
  logic ctrl_step;
  slot_t update_slot;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic quiesced_q;
  logic [1:0] ch_enable;
  log2n_t [1:0] ch_log2_nr;
  logic [1:0][4:0] ch_log2_slots;
  base_t [1:0] ch_ring_base;
  base_t [1:0] ch_status_base;
  logic [1:0][31:0] ch_gap_limit;
  logic [1:0][31:0] ch_dup_window;
  job_prm_t stage;
  logic [1:0][WIDE_COUNT-1:0][31:0] wide_hi;

  // Access decode
  logic [15:0] addr;
  logic access;
  logic in_global;
  logic in_channel;
  logic in_record;
  logic in_stage;
  logic in_stat;
  logic channel;
  logic mapped;
  logic [31:0] image;
  logic [31:0] merged;
  logic [IRQ_W-1:0] cmd;
  logic write;
  logic read;
  logic quiesced;
  logic [1:0] cfg_locked;
  logic cfg_reject;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  ingest_stat_t stat;
  logic copy_request;
  logic hold;

  assign addr = apb.paddr;
  assign access = apb.psel && apb.penable && apb.pready;
  assign in_global = addr[15:6] == 10'h000;
  assign in_channel = addr[15:6] == 10'h001;
  assign in_record = addr[15:5] == 11'h004;
  assign in_stage = addr[15:8] == 8'h01;
  assign in_stat = addr[15:8] == 8'h02;
  assign channel = in_stat ? addr[7] : addr[5];
  assign stat = ingest.stat[channel];
  assign quiesced = ctrl_quiesce && axi_idle;

  // Read image of the addressed register
  always_comb begin
    image  = '0;
    mapped = 1'b0;

    if (in_global) begin
      mapped = 1'b1;
      unique case (addr[5:0])
        G_ID: image = LIP_ID;
        G_VERSION: image = LIP_VERSION;
        G_BUILD: image = {20'd0, 4'(LOG2_N), 7'd0, 1'(BUILD)};
        G_CTRL: image = {30'd0, ctrl_step, ctrl_quiesce};
        G_CMD: image = '0;
        G_STATUS:
        image = {
          11'd0,
          job.rec_count,
          1'b0,
          job.active_slot,
          job.active_pass,
          job.queue_count,
          quiesced,
          job.held,
          job.active,
          axi_idle
        };
        G_SUBMIT_RESULT:
        image = {21'd0, job.submit_slot, job.submit_reason, 2'd0, job.submit_ok, job.submit_done};
        G_UPDATE_SLOT: image = {29'd0, update_slot};
        G_UPDATE_RESULT: image = {24'd0, job.update_reason, 2'd0, job.update_ok, job.update_done};
        G_IRQ_STATUS: image = {18'd0, irq_status};
        G_IRQ_ENABLE: image = {18'd0, irq_enable};
        G_CH0_RELEASE: image = job.release_pt[0];
        G_CH1_RELEASE: image = job.release_pt[1];
        default: mapped = 1'b0;
      endcase
    end

    if (in_channel) begin
      mapped = 1'b1;
      unique case (addr[4:0])
        C_CTRL: image = {31'd0, ch_enable[channel]};
        C_CFG: image = {19'd0, ch_log2_slots[channel], 4'd0, ch_log2_nr[channel]};
        C_RING_LO: image = {ch_ring_base[channel][31:6], 6'd0};
        C_RING_HI: image = {24'd0, ch_ring_base[channel][AXI_ADDR_W-1:32]};
        C_STATUS_LO: image = {ch_status_base[channel][31:6], 6'd0};
        C_STATUS_HI: image = {24'd0, ch_status_base[channel][AXI_ADDR_W-1:32]};
        C_GAP_LIMIT: image = ch_gap_limit[channel];
        C_DUP_WINDOW: image = ch_dup_window[channel];
        default: mapped = 1'b0;
      endcase
    end

    // Record fields read as zero while the FIFO is empty
    if (in_record) begin
      mapped = 1'b1;
      unique case (addr[4:0])
        R_TAG: image = {job.rec_valid, 10'd0, job.rec.channel, 1'b0, job.rec.slot, job.rec.tag};
        R_STATUS: image = {23'd0, job.rec.status};
        R_ADDR_LO: image = job.rec.err_addr[31:0];
        R_ADDR_HI: image = {24'd0, job.rec.err_addr[AXI_ADDR_W-1:32]};
        R_SLOT_BAD: image = job.rec.slot_bad_count;
        R_NONFINITE: image = job.rec.nonfinite_count;
        R_POP: image = '0;
        default: mapped = 1'b0;
      endcase
      if (!job.rec_valid) image = '0;
    end

    if (in_stage) begin
      mapped = 1'b1;
      if (addr[7]) begin
        image = stage.geo[addr[6:2]];
      end else begin
        unique case (addr[7:0])
          J_CTRL:
          image = {
            1'b0,
            stage.looks_az_m1,
            1'b0,
            stage.looks_rg_m1,
            2'd0,
            stage.out_fmt,
            stage.hold_raw,
            stage.replica,
            stage.mode,
            stage.channel,
            stage.tag
          };
          J_SIZE: image = {24'd0, stage.log2_np, stage.log2_nr};
          J_CHIRP_LEN: image = {17'd0, stage.chirp_len};
          J_APERTURE: image = {17'd0, stage.aperture};
          J_AZ_START: image = {18'd0, stage.az_start};
          J_P0: image = stage.p0;
          J_WORK_LO: image = stage.work_base[31:0];
          J_WORK_HI: image = {24'd0, stage.work_base[AXI_ADDR_W-1:32]};
          J_OUT_LO: image = stage.out_base[31:0];
          J_OUT_HI: image = {24'd0, stage.out_base[AXI_ADDR_W-1:32]};
          J_OUT_STRIDE: image = stage.out_stride;
          J_RTABLE_LO: image = stage.rtable_base[31:0];
          J_RTABLE_HI: image = {24'd0, stage.rtable_base[AXI_ADDR_W-1:32]};
          J_ATABLE_LO: image = stage.atable_base[31:0];
          J_ATABLE_HI: image = {24'd0, stage.atable_base[AXI_ADDR_W-1:32]};
          J_DCE_LO: image = stage.dce_base[31:0];
          J_DCE_HI: image = {24'd0, stage.dce_base[AXI_ADDR_W-1:32]};
          J_OUT_SCALE: image = stage.out_scale;
          J_AUX_LO: image = stage.aux_base[31:0];
          J_AUX_HI: image = {24'd0, stage.aux_base[AXI_ADDR_W-1:32]};
          default: mapped = 1'b0;
        endcase
      end
    end

    // A HI word returns the value captured by the last read of its LO word
    if (in_stat) begin
      mapped = 1'b1;
      unique case (addr[6:0])
        S_PULSES_LO: image = stat.pulses[31:0];
        S_PULSES_HI: image = wide_hi[channel][WIDE_PULSES];
        S_SAMPLES_LO: image = stat.samples[31:0];
        S_SAMPLES_HI: image = wide_hi[channel][WIDE_SAMPLES];
        S_GAP_EVENTS: image = stat.gap_events;
        S_GAP_PULSES: image = stat.gap_pulses;
        S_GAP_FIRST: image = stat.first_missing;
        S_DUPLICATES: image = stat.duplicates;
        S_RESYNCS: image = stat.resyncs;
        S_SHORT: image = stat.short_pulses;
        S_LONG: image = stat.long_pulses;
        S_OVERFLOWS: image = stat.overflows;
        S_WRITE_ERRORS: image = stat.write_errors;
        S_LAST_COUNT: image = stat.last_count;
        S_LAST_VALID: image = {31'd0, stat.last_valid};
        S_SUM_I_LO: image = stat.sum_i[31:0];
        S_SUM_I_HI: image = wide_hi[channel][WIDE_SUM_I];
        S_SUM_Q_LO: image = stat.sum_q[31:0];
        S_SUM_Q_HI: image = wide_hi[channel][WIDE_SUM_Q];
        S_POWER_LO: image = stat.power[31:0];
        S_POWER_HI: image = wide_hi[channel][WIDE_POWER];
        default: mapped = 1'b0;
      endcase
    end

    if (addr[1:0] != 2'b00) mapped = 1'b0;
    if (!mapped) image = '0;
  end

  // APB response. The request pulse covers the cycle before lip_seq shows
  // its copy as busy, so a SUBMIT or UPDATE holds the next access until the
  // copy has written its last row.
  assign hold = copy_request || job.copy_busy;
  assign apb.pready = rst_n && !hold;
  assign apb.pslverr = access && !mapped;
  assign apb.prdata = (access && !apb.pwrite) ? image : '0;

  // A write without any strobe changes nothing
  assign write = access && apb.pwrite && mapped && (apb.pstrb != 4'd0);
  assign read = access && !apb.pwrite && mapped;
  assign merged = merge(image, apb.pwdata, apb.pstrb);
  assign cmd = apb.pwdata[IRQ_W-1:0] & {{(IRQ_W - 8) {apb.pstrb[1]}}, {8{apb.pstrb[0]}}};

  // Ring geometry is locked while the channel runs or has jobs
  assign cfg_locked = ch_enable | job.chan_jobs;
  assign cfg_reject = write && in_channel && cfg_locked[channel] && (addr[4:0] inside {
    C_CFG, C_RING_LO, C_RING_HI, C_STATUS_LO, C_STATUS_HI});

  // Global and channel registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_quiesce <= 1'b0;
      ctrl_step <= 1'b0;
      update_slot <= '0;
      irq_enable <= '0;
      ch_enable <= '0;
      ch_log2_nr <= '0;
      ch_log2_slots <= '0;
      ch_ring_base <= '0;
      ch_status_base <= '0;
      ch_gap_limit <= {GAP_LIMIT_RESET, GAP_LIMIT_RESET};
      ch_dup_window <= {DUP_WINDOW_RESET, DUP_WINDOW_RESET};
    end else if (write && in_global) begin
      unique case (addr[5:0])
        G_CTRL: begin
          ctrl_quiesce <= merged[0];
          ctrl_step <= merged[1];
        end
        G_UPDATE_SLOT: update_slot <= merged[2:0];
        G_IRQ_ENABLE: irq_enable <= merged[IRQ_W-1:0] & IRQ_MASK;
        default: ;
      endcase
    end else if (write && in_channel) begin
      unique case (addr[4:0])
        C_CTRL: ch_enable[channel] <= merged[0];
        C_GAP_LIMIT: ch_gap_limit[channel] <= merged;
        C_DUP_WINDOW: ch_dup_window[channel] <= merged;
        default: ;
      endcase
      if (!cfg_locked[channel]) begin
        unique case (addr[4:0])
          C_CFG: begin
            ch_log2_nr[channel] <= merged[3:0];
            ch_log2_slots[channel] <= merged[12:8];
          end
          C_RING_LO: ch_ring_base[channel][31:6] <= merged[31:6];
          C_RING_HI: ch_ring_base[channel][AXI_ADDR_W-1:32] <= merged[7:0];
          C_STATUS_LO: ch_status_base[channel][31:6] <= merged[31:6];
          C_STATUS_HI: ch_status_base[channel][AXI_ADDR_W-1:32] <= merged[7:0];
          default: ;
        endcase
      end
    end
  end

  // Staging bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else if (write && in_stage) begin
      if (addr[7]) begin
        stage.geo[addr[6:2]] <= merged;
      end else begin
        unique case (addr[7:0])
          J_CTRL: begin
            stage.tag <= merged[15:0];
            stage.channel <= merged[16];
            stage.mode <= job_mode_t'(merged[17]);
            stage.replica <= merged[18];
            stage.hold_raw <= merged[19];
            stage.out_fmt <= out_fmt_t'(merged[21:20]);
            stage.looks_rg_m1 <= merged[26:24];
            stage.looks_az_m1 <= merged[30:28];
          end
          J_SIZE: begin
            stage.log2_nr <= merged[3:0];
            stage.log2_np <= merged[7:4];
          end
          J_CHIRP_LEN: stage.chirp_len <= merged[LOG2_N_MAX:0];
          J_APERTURE: stage.aperture <= merged[LOG2_N_MAX:0];
          J_AZ_START: stage.az_start <= merged[LOG2_N_MAX-1:0];
          J_P0: stage.p0 <= merged;
          J_WORK_LO: stage.work_base[31:0] <= merged;
          J_WORK_HI: stage.work_base[AXI_ADDR_W-1:32] <= merged[7:0];
          J_OUT_LO: stage.out_base[31:0] <= merged;
          J_OUT_HI: stage.out_base[AXI_ADDR_W-1:32] <= merged[7:0];
          J_OUT_STRIDE: stage.out_stride <= merged;
          J_RTABLE_LO: stage.rtable_base[31:0] <= merged;
          J_RTABLE_HI: stage.rtable_base[AXI_ADDR_W-1:32] <= merged[7:0];
          J_ATABLE_LO: stage.atable_base[31:0] <= merged;
          J_ATABLE_HI: stage.atable_base[AXI_ADDR_W-1:32] <= merged[7:0];
          J_DCE_LO: stage.dce_base[31:0] <= merged;
          J_DCE_HI: stage.dce_base[AXI_ADDR_W-1:32] <= merged[7:0];
          J_OUT_SCALE: stage.out_scale <= merged;
          J_AUX_LO: stage.aux_base[31:0] <= merged;
          J_AUX_HI: stage.aux_base[AXI_ADDR_W-1:32] <= merged[7:0];
          default: ;
        endcase
      end
    end
  end

  // Wide counter capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide_hi <= '0;
    end else if (read && in_stat) begin
      unique case (addr[6:0])
        S_PULSES_LO: wide_hi[channel][WIDE_PULSES] <= stat.pulses[63:32];
        S_SAMPLES_LO: wide_hi[channel][WIDE_SAMPLES] <= stat.samples[63:32];
        S_SUM_I_LO: wide_hi[channel][WIDE_SUM_I] <= stat.sum_i[63:32];
        S_SUM_Q_LO: wide_hi[channel][WIDE_SUM_Q] <= stat.sum_q[63:32];
        S_POWER_LO: wide_hi[channel][WIDE_POWER] <= stat.power[63:32];
        default: ;
      endcase
    end
  end

  // Requests to lip_seq
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.submit <= 1'b0;
      job.update <= 1'b0;
      job.resume <= 1'b0;
      job.abort <= '0;
      job.release_wr <= '0;
      job.release_val <= '0;
      job.rec_pop <= 1'b0;
      copy_request <= 1'b0;
    end else begin
      copy_request <= write && in_global && addr[5:0] == G_CMD && (cmd[0] || cmd[1]);
      job.submit <= write && in_global && addr[5:0] == G_CMD && cmd[0];
      job.update <= write && in_global && addr[5:0] == G_CMD && cmd[1];
      job.resume <= write && in_global && addr[5:0] == G_CMD && cmd[2];
      job.abort <= (write && in_global && addr[5:0] == G_CMD) ? cmd[5:4] : 2'b00;
      job.release_wr[0] <= write && in_global && addr[5:0] == G_CH0_RELEASE;
      job.release_wr[1] <= write && in_global && addr[5:0] == G_CH1_RELEASE;
      if (write && in_global && addr[5:0] inside {G_CH0_RELEASE, G_CH1_RELEASE})
        job.release_val[addr[2]] <= merged;
      job.rec_pop <= write && in_record && addr[4:0] == R_POP;
    end
  end

  assign job.stage = stage_view(stage);

  // Staging rows for the slot copy
  always_ff @(posedge clk) job.copy_data <= prm_row(stage, job.copy_row);
  assign job.update_slot = update_slot;
  assign job.step = ctrl_step;

  // Interrupt status, a bit set in the cycle it is cleared stays set
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_JOB_DONE] = job.job_done;
    irq_set[IRQ_JOB_ERROR] = job.job_error;
    irq_set[IRQ_HOLD] = job.hold_event;
    for (int ch = 0; ch < 2; ch++) begin
      irq_set[IRQ_OVERFLOW+ch] = ingest.evt[ch].overflow;
      irq_set[IRQ_RESYNC+ch] = ingest.evt[ch].resync;
      irq_set[IRQ_GAP+ch] = ingest.evt[ch].gap;
      irq_set[IRQ_WRERR+ch] = ingest.evt[ch].write_error;
    end
    irq_set[IRQ_QUIESCED] = quiesced && !quiesced_q;
    irq_set[IRQ_CFG_REJECT] = cfg_reject;
    irq_clear = (write && in_global && addr[5:0] == G_IRQ_STATUS) ? cmd : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      quiesced_q <= 1'b0;
    end else begin
      irq_status <= ((irq_status & ~irq_clear) | irq_set) & IRQ_MASK;
      quiesced_q <= quiesced;
    end
  end

  assign irq = |(irq_status & irq_enable);
  assign quiesce = ctrl_quiesce;

  // Channel settings for ingest and the sequencer
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      ingest.cfg[ch].enable = ch_enable[ch];
      ingest.cfg[ch].log2_nr = ch_log2_nr[ch];
      ingest.cfg[ch].log2_slots = ch_log2_slots[ch];
      ingest.cfg[ch].ring_base = {ch_ring_base[ch], 6'd0};
      ingest.cfg[ch].status_base = {ch_status_base[ch], 6'd0};
      ingest.cfg[ch].gap_limit = ch_gap_limit[ch];
      ingest.cfg[ch].dup_window = ch_dup_window[ch];
    end
  end

endmodule
