// Gate-level reset check of lip_csr, started from X
`timescale 1ns / 10ps
module lip_csr_gls_tb;
  import lip_pkg::*;

  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic job_submit;
  job_stage_t job_stage;
  prm_row_t job_copy_data;
  logic job_update;
  slot_t job_update_slot;
  logic [1:0] job_abort;
  logic job_resume;
  logic job_step;
  logic [1:0] job_release_wr;
  logic [1:0][31:0] job_release_val;
  logic job_rec_pop;
  ingest_cfg_t [1:0] ingest_cfg;
  logic quiesce;
  logic irq;

  int failures = 0;
  int checks = 0;

  always #1.5 clk = ~clk;

  lip_csr_pnr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .job_submit       (job_submit),
      .job_stage        (job_stage),
      .job_update       (job_update),
      .job_update_slot  (job_update_slot),
      .job_abort        (job_abort),
      .job_resume       (job_resume),
      .job_step         (job_step),
      .job_release_wr   (job_release_wr),
      .job_release_val  (job_release_val),
      .job_rec_pop      (job_rec_pop),
      .job_copy_row     ('0),
      .job_copy_data    (job_copy_data),
      .job_copy_busy    (1'b0),
      .job_submit_done  (1'b0),
      .job_submit_ok    (1'b0),
      .job_submit_reason(RSN_OK),
      .job_submit_slot  (3'd0),
      .job_update_done  (1'b0),
      .job_update_ok    (1'b0),
      .job_update_reason(RSN_OK),
      .job_release_pt   ('0),
      .job_queue_count  (4'd0),
      .job_chan_jobs    (2'd0),
      .job_active       (1'b0),
      .job_active_slot  (3'd0),
      .job_active_pass  (PASS_NONE),
      .job_held         (1'b0),
      .job_rec_valid    (1'b0),
      .job_rec          ('0),
      .job_rec_count    ('0),
      .job_done         (1'b0),
      .job_error        (1'b0),
      .job_hold_event   (1'b0),
      .ingest_cfg       (ingest_cfg),
      .ingest_stat      ('0),
      .ingest_evt       ('0),
      .quiesce          (quiesce),
      .axi_idle         (1'b1),
      .irq              (irq)
  );

  task automatic expect_known(input string name, input logic [63:0] value);
    checks++;
    if ($isunknown(value)) begin
      $display("lip_csr gls: %s is %b after reset", name, value);
      failures++;
    end
  endtask

  task automatic check_controls();
    expect_known("apb_pready", 64'(apb_pready));
    expect_known("apb_pslverr", 64'(apb_pslverr));
    expect_known("job_submit", 64'(job_submit));
    expect_known("job_update", 64'(job_update));
    expect_known("job_abort", 64'(job_abort));
    expect_known("job_resume", 64'(job_resume));
    expect_known("job_step", 64'(job_step));
    expect_known("job_release_wr", 64'(job_release_wr));
    expect_known("job_rec_pop", 64'(job_rec_pop));
    expect_known("ingest_cfg[0].enable", 64'(ingest_cfg[0].enable));
    expect_known("ingest_cfg[1].enable", 64'(ingest_cfg[1].enable));
    expect_known("quiesce", 64'(quiesce));
    expect_known("irq", 64'(irq));
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Every control output is known from the first cycle out of reset
    repeat (3) begin
      @(negedge clk);
      check_controls();
    end

    // One read of the ID register
    apb_psel  = 1'b1;
    apb_paddr = 16'h0000;
    @(negedge clk);
    apb_penable = 1'b1;
    #0.5;
    checks++;
    if (apb_pready !== 1'b1 || apb_prdata !== LIP_ID) begin
      $display("lip_csr gls: ID read returned %h, pready %b", apb_prdata, apb_pready);
      failures++;
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);
    check_controls();

    $display("lip_csr gls: %0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1);
    $finish;
  end

endmodule
