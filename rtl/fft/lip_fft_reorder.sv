// Natural-order output buffer. Each tick reads the word of the line before
// and writes the new line to the same address one tick later, with the
// address order switching between natural and bit-reversed every line. The
// buffer is four one-port banks selected by the top and bottom address bits,
// which differ between any two consecutive addresses in either order, so the
// read and the write of a tick never meet in one bank.
module lip_fft_reorder
  import lip_pkg::*;
  import lip_fft_pkg::*;
#(
    parameter int LOG2_N = 14
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   flush,
    input  logic   en,
    input  logic   load,
    input  log2n_t log2_n,
    input  logic   inverse,
    input  cplx_t  x,
    output cplx_t  y
);

  localparam int INDEX_W = LOG2_N + 1;
  localparam int BANKS = 4;
  localparam int WORD_W = LOG2_N - 2;

  typedef logic [LOG2_N-1:0] addr_t;

  function automatic fp32_t scale(fp32_t value, log2n_t shift);
    if (value[30:23] == 8'hFF) return value;
    if (value[30:23] <= 8'(shift)) return {value[31], 31'd0};
    return {value[31], value[30:23] - 8'(shift), value[22:0]};
  endfunction

  function automatic addr_t reverse(addr_t value);
    addr_t result;
    for (int i = 0; i < LOG2_N; i++) result[i] = value[LOG2_N-1-i];
    return result;
  endfunction

  // Line position at the buffer input
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] init_index;
  logic [INDEX_W-1:0] mask;
  log2n_t log2_n_q;
  logic inverse_q;
  logic [1:0] write_ok;
  addr_t position;
  logic line_odd;
  addr_t address;

  always_comb begin
    init_index = '0;
    for (int n = LOG2_N_MIN; n <= LOG2_N; n++) begin
      if (int'(log2_n) == n) init_index = INDEX_W'(-sdf_latency(n));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index <= '0;
      mask <= '0;
      log2_n_q <= log2n_t'(LOG2_N);
      inverse_q <= 1'b0;
    end else if (load) begin
      index <= init_index;
      mask <= (INDEX_W'(1) << log2_n) - INDEX_W'(1);
      log2_n_q <= log2_n;
      inverse_q <= inverse;
    end else if (en) begin
      index <= index + INDEX_W'(1);
    end
  end

  assign position = addr_t'(index & mask);
  assign line_odd = index[log2_n_q];
  assign address  = line_odd ? reverse(position) >> (LOG2_N - int'(log2_n_q)) : position;

  // Writes wait until the write address register holds a position of this pass
  always_ff @(posedge clk) begin
    if (!rst_n || flush || load) begin
      write_ok <= '0;
    end else if (en) begin
      write_ok <= {write_ok[0], 1'b1};
    end
  end

  // Read address and write data
  cplx_t data_q;
  cplx_t data_w;
  addr_t read_addr;
  addr_t write_addr;

  always_ff @(posedge clk) begin
    if (en) begin
      data_q.re <= inverse_q ? scale(x.re, log2_n_q) : x.re;
      data_q.im <= inverse_q ? scale(x.im, log2_n_q) : x.im;
      data_w <= data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr  <= '0;
      write_addr <= '0;
    end else if (en) begin
      read_addr  <= address;
      write_addr <= read_addr;
    end
  end

  // Banks
  logic [1:0] read_bank;
  logic [1:0] write_bank;
  logic [WORD_W-1:0] read_word;
  logic [WORD_W-1:0] write_word;
  logic write;
  logic [BANKS-1:0][CPLX_W-1:0] bank_rdata;
  logic [RAM_RD_LAT-1:0][1:0] read_bank_line;
  cplx_t ram_rdata;

  function automatic logic [1:0] bank_of(addr_t value, log2n_t bits);
    return {value[bits-1], value[0]};
  endfunction

  function automatic logic [WORD_W-1:0] word_of(addr_t value, log2n_t bits);
    addr_t low = value & ((addr_t'(1) << (bits - 1)) - addr_t'(1));
    return WORD_W'(low >> 1);
  endfunction

  assign read_bank = bank_of(read_addr, log2_n_q);
  assign write_bank = bank_of(write_addr, log2_n_q);
  assign read_word = word_of(read_addr, log2_n_q);
  assign write_word = word_of(write_addr, log2_n_q);
  assign write = write_ok[1];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write && (write_bank == 2'(b));
    assign bank_read  = read_bank == 2'(b);

    lip_ram_sp #(
        .WIDTH(CPLX_W),
        .DEPTH(1 << WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (en && (bank_write || bank_read)),
        .we   (bank_write),
        .addr (bank_write ? write_word : read_word),
        .wdata(data_w),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    read_bank_line <= {read_bank_line[RAM_RD_LAT-2:0], read_bank};
  end

  assign ram_rdata = bank_rdata[read_bank_line[RAM_RD_LAT-1]];

  lip_fft_rdbuf #(
      .WIDTH(CPLX_W)
  ) u_rdbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .en   (en),
      .read (1'b1),
      .rdata(ram_rdata),
      .data (y)
  );

endmodule
