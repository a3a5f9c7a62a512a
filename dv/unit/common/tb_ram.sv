// RAM wrappers against a plain array, built once with the behavioural arrays
// and once with LIP_ASAP7 and the macro models
`include "dv/unit/common/tb_watchdog.svh"

module ram_bench #(
    parameter bit ONE_PORT = 1'b1,
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import lip_pkg::RAM_RD_LAT;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CYCLES = 30000;

  logic en;
  logic we;
  logic re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  if (ONE_PORT) begin : g_sp
    lip_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (waddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    lip_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end

  typedef struct {
    logic check;
    logic [WIDTH-1:0] value;
  } expect_t;

  logic [WIDTH-1:0] model[DEPTH];
  logic written[DEPTH];
  expect_t pipe[RAM_RD_LAT];
  int reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  // Addresses near both ends of the array and in between, so every tile row
  // is reached
  function automatic logic [ADDR_W-1:0] random_address();
    case ($urandom_range(
        0, 3
    ))
      0: return ADDR_W'($urandom_range(0, (DEPTH < 8) ? DEPTH - 1 : 7));
      1: return ADDR_W'(DEPTH - 1 - $urandom_range(0, (DEPTH < 8) ? DEPTH - 1 : 7));
      default: return ADDR_W'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

  initial begin
    expect_t next;
    logic [ADDR_W-1:0] write_address;
    logic [ADDR_W-1:0] read_address;

    void'($urandom(SEED));
    errors = 0;
    reads = 0;
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;
    for (int i = 0; i < RAM_RD_LAT; i++) pipe[i].check = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Read data of the operation RAM_RD_LAT cycles back
      if (pipe[RAM_RD_LAT-1].check) begin
        reads++;
        if (rdata !== pipe[RAM_RD_LAT-1].value) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR %m: read got %h want %h", rdata, pipe[RAM_RD_LAT-1].value);
          end
        end
      end
      for (int i = RAM_RD_LAT - 1; i > 0; i--) pipe[i] = pipe[i-1];

      // Operation of the cycle that just ended
      next.check = 1'b0;
      if (ONE_PORT) begin
        if (en && !we && written[waddr]) next = '{check: 1'b1, value: model[waddr]};
        if (en && we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
        end
      end else begin
        if (re && written[raddr]) next = '{check: 1'b1, value: model[raddr]};
        if (we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
        end
      end
      pipe[0] = next;

      // Next operation. Early on mostly writes, to fill the array.
      en <= $urandom_range(0, 3) != 0;
      we <= $urandom_range(0, 99) < ((cycle < 3 * DEPTH) ? 80 : 40);
      re <= $urandom_range(0, 3) != 0;
      write_address = random_address();
      read_address  = random_address();
      // A read of the address being written is undefined, so it is moved
      if (read_address == write_address) begin
        read_address = ADDR_W'((int'(read_address) + 1) % DEPTH);
      end
      waddr <= write_address;
      raddr <= read_address;
      wdata <= random_word();
    end

    if (reads < CYCLES / 10) begin
      errors++;
      $display("ERROR %m: only %0d reads checked", reads);
    end
    $display("%m: %0d errors, %0d reads checked", errors, reads);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int BENCHES = 11;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  // One port
  ram_bench #(
      .WIDTH(32),
      .DEPTH(64),
      .SEED (21)
  ) u_sp_32x64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_bench #(
      .WIDTH(64),
      .DEPTH(1024),
      .SEED (22)
  ) u_sp_64x1024 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_bench #(
      .WIDTH(39),
      .DEPTH(4096),
      .SEED (23)
  ) u_sp_39x4096 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_bench #(
      .WIDTH(100),
      .DEPTH(300),
      .SEED (24)
  ) u_sp_100x300 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_bench #(
      .WIDTH(256),
      .DEPTH(64),
      .SEED (25)
  ) u_sp_256x64 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_bench #(
      .WIDTH(21),
      .DEPTH(250),
      .SEED (26)
  ) u_sp_21x250 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // One read and one write port
  ram_bench #(
      .ONE_PORT(1'b0),
      .WIDTH   (16),
      .DEPTH   (32),
      .SEED    (31)
  ) u_rf_16x32 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  ram_bench #(
      .ONE_PORT(1'b0),
      .WIDTH   (64),
      .DEPTH   (256),
      .SEED    (32)
  ) u_rf_64x256 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  ram_bench #(
      .ONE_PORT(1'b0),
      .WIDTH   (46),
      .DEPTH   (100),
      .SEED    (33)
  ) u_rf_46x100 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  ram_bench #(
      .ONE_PORT(1'b0),
      .WIDTH   (130),
      .DEPTH   (128),
      .SEED    (34)
  ) u_rf_130x128 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  ram_bench #(
      .ONE_PORT(1'b0),
      .WIDTH   (40),
      .DEPTH   (256),
      .SEED    (35)
  ) u_rf_40x256 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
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
`ifdef LIP_ASAP7
    $display("tb_ram with the LIP_ASAP7 macro tiling");
`else
    $display("tb_ram with behavioural arrays");
`endif
    // One check per RAM configuration
    $display("%0d passed, %0d failed", clean, BENCHES - clean);
    if (total != 0) $fatal(1, "ram: %0d errors", total);
    $finish;
  end

  function automatic int dirty_count();
    int count = 0;
    for (int i = 0; i < BENCHES; i++) count += int'(errors[i] != 0);
    return count;
  endfunction

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME           ("ram"),
      .LABEL          (""),
      .LIMIT          (64'd140_000),
      .HANG_TAKES_PASS(1'b1)
  ) u_watchdog (
      .clk        (clk),
      .passed     (BENCHES - dirty_count()),
      .failed     (dirty_count()),
      .case_failed(1'b0)
  );

endmodule
