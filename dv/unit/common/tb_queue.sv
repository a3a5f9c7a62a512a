// lip_fifo and lip_skid with random valid and ready, a reset in mid-traffic
// and a full-rate stretch. The bound checkers run throughout.
`include "dv/unit/common/tb_watchdog.svh"

module queue_bench #(
    parameter bit SKID  = 1'b0,
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int RANDOM_CYCLES = 40000;
  localparam int RATE_CYCLES = 1000;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  if (SKID) begin : g_skid
    lip_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end else begin : g_fifo
    lip_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  lip_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  logic head_due;
  int in_percent;
  int out_percent;
  int cycle;
  int transfers;
  logic measuring;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = random_word();
    in_percent = 50;
    out_percent = 50;
    measuring = 1'b0;
    head_due = 1'b0;
    transfers = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < RANDOM_CYCLES + RATE_CYCLES + 50; cycle++) begin
      @(posedge clk);

      // Scoreboard, on the handshakes of the cycle that just ended
      if (rst_n) begin
        // An entry pushed into an empty queue is at the head a cycle later
        if (head_due && !out_valid) begin
          errors++;
          $display("ERROR %m: entry pushed into an empty queue is not at the head");
        end
        head_due = in_valid && in_ready && (model.size() == 0);
        if (!SKID && (count != COUNT_W'(model.size()))) begin
          errors++;
          $display("ERROR %m: count %0d, holding %0d", count, model.size());
        end
        if (out_valid && out_ready) begin
          if (model.size() == 0) begin
            errors++;
            $display("ERROR %m: output with nothing pushed");
          end else begin
            if (out_data !== model[0]) begin
              errors++;
              $display("ERROR %m: got %h want %h", out_data, model[0]);
            end
            void'(model.pop_front());
          end
          if (measuring) transfers++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          in_data <= random_word();
        end
      end

      // Reset in mid-traffic discards the contents
      if (cycle == RANDOM_CYCLES / 2) begin
        rst_n <= 1'b0;
        model.delete();
        head_due = 1'b0;
      end
      if (cycle == RANDOM_CYCLES / 2 + 3) rst_n <= 1'b1;

      // Rates change every few hundred cycles, then a full-rate stretch
      if (cycle % 500 == 0 && cycle < RANDOM_CYCLES) begin
        in_percent  = 10 + 30 * $urandom_range(0, 3);
        out_percent = 10 + 30 * $urandom_range(0, 3);
      end
      if (cycle == RANDOM_CYCLES) begin
        in_percent  = 100;
        out_percent = 100;
      end
      measuring = (cycle >= RANDOM_CYCLES + 50) && (cycle < RANDOM_CYCLES + 50 + RATE_CYCLES);

      // A valid is held until it is taken
      if (!(in_valid && !in_ready)) in_valid <= $urandom_range(1, 100) <= in_percent;
      out_ready <= $urandom_range(1, 100) <= out_percent;
    end

    // One transfer a cycle at full rate, except for a single entry
    if (transfers < ((DEPTH == 1 && !SKID) ? RATE_CYCLES / 2 - 1 : RATE_CYCLES - 2)) begin
      errors++;
      $display("ERROR %m: %0d transfers in %0d full-rate cycles", transfers, RATE_CYCLES);
    end
    $display("%m: %0d errors, %0d transfers in %0d full-rate cycles", errors, transfers,
             RATE_CYCLES);
    done = 1'b1;
  end

endmodule

module tb_queue;

  localparam int BENCHES = 8;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  queue_bench #(
      .SKID (1'b1),
      .WIDTH(33),
      .SEED (11)
  ) u_skid (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  queue_bench #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (12)
  ) u_fifo_1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  queue_bench #(
      .WIDTH(16),
      .DEPTH(2),
      .SEED (13)
  ) u_fifo_2 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  queue_bench #(
      .WIDTH(12),
      .DEPTH(5),
      .SEED (14)
  ) u_fifo_5 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  queue_bench #(
      .WIDTH(32),
      .DEPTH(16),
      .SEED (15)
  ) u_fifo_16 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // RAM-based
  queue_bench #(
      .WIDTH(40),
      .DEPTH(128),
      .SEED (16)
  ) u_fifo_ram_128 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  queue_bench #(
      .WIDTH(64),
      .DEPTH(100),
      .SEED (17)
  ) u_fifo_ram_100 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  queue_bench #(
      .WIDTH(1024),
      .DEPTH(5),
      .SEED (18)
  ) u_fifo_ram_5 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  initial begin
    int total;
    int clean;
    wait (done == '1);
    total = 0;
    clean = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total += errors[i];
      if (errors[i] == 0) clean++;
    end
    // One check per queue configuration
    $display("%0d passed, %0d failed", clean, BENCHES - clean);
    if (total != 0) $fatal(1, "queue: %0d errors", total);
    $finish;
  end

  function automatic int dirty_count();
    int count = 0;
    for (int i = 0; i < BENCHES; i++) count += int'(errors[i] != 0);
    return count;
  endfunction

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME           ("queue"),
      .LABEL          (""),
      .LIMIT          (64'd170_000),
      .HANG_TAKES_PASS(1'b1)
  ) u_watchdog (
      .clk        (clk),
      .passed     (BENCHES - dirty_count()),
      .failed     (dirty_count()),
      .case_failed(1'b0)
  );

endmodule
