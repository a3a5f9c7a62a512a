// Pass A write-combining buffer. Four range lines are kept in four one-port
// RAMs, one per pulse of a group, as cell pairs of 128 bits. A block (cp, pq)
// is drained once the fourth pulse of its group has written cell pair cp, and
// a slow W channel stalls the input instead of overwriting. A write that meets
// a drain read on its RAM port waits one cycle in a holding register.
module lip_ct_wcb
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic go,
    input logic stop,
    input log2n_t log2_nr,
    input log2n_t log2_np,
    input logic [LOG2_N-1:0] cell_pairs,

    input  logic  in_valid,
    output logic  in_ready,
    input  cplx_t in_data,

    input  logic  block_space,
    output logic  block_take,
    output logic  beat_valid,
    output beat_t beat_data,
    output logic  beat_last,

    output logic active
);

  localparam int LINES = 4;
  localparam int WORDS = 1 << (LOG2_N - 1);
  localparam int WORD_W = 2 * CPLX_W;

  logic running;
  logic stopping;

  // Write side
  logic [LOG2_N:0] pulse;
  logic [LOG2_N-1:0] range_cell;
  cplx_t pair_low;
  logic [LOG2_N-1:0] group;
  logic [LOG2_N-1:0] pair;
  logic [1:0] line;
  logic cell_valid;
  logic slot_free;
  logic input_done;
  logic in_fire;

  // Drain side
  logic [LOG2_N-1:0] drain_group;
  logic [LOG2_N-1:0] drain_pair;
  logic drain_phase;
  logic [LOG2_N-1:0] pairs_done;
  logic drain_ready;
  logic drain_done;
  logic read_low;
  logic read_high;
  logic [RAM_RD_LAT-1:0] read_valid;
  logic [RAM_RD_LAT-1:0] read_phase;

  logic [LINES-1:0] write_enable;
  logic [LINES-1:0][WORD_W-1:0] read_data;

  logic [LOG2_N:0] n_r;
  logic [LOG2_N:0] n_p;
  logic [LOG2_N-1:0] groups;

  assign n_r = (LOG2_N + 1)'(1) << log2_nr;
  assign n_p = (LOG2_N + 1)'(1) << log2_np;
  assign groups = LOG2_N'(n_p >> 2);

  assign group = LOG2_N'(pulse >> 2);
  assign line = pulse[1:0];
  assign pair = range_cell >> 1;
  assign cell_valid = pair < cell_pairs;
  assign input_done = pulse == n_p;

  // A range_cell pair is free once the previous group's block there has been read
  assign slot_free = (group == '0) || (drain_group == group) ||
      ((drain_group + LOG2_N'(1) == group) && (drain_pair > pair));

  assign in_ready = running && (stopping || (!input_done && (!cell_valid || slot_free)));
  assign in_fire = in_valid && in_ready && !stopping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      stopping <= 1'b0;
      pulse <= '0;
      range_cell <= '0;
    end else if (go) begin
      running <= 1'b1;
      stopping <= 1'b0;
      pulse <= '0;
      range_cell <= '0;
    end else begin
      if (running && stop) stopping <= 1'b1;

      if (in_fire) begin
        if (range_cell == LOG2_N'(n_r - (LOG2_N + 1)'(1))) begin
          range_cell <= '0;
          pulse <= pulse + (LOG2_N + 1)'(1);
        end else begin
          range_cell <= range_cell + LOG2_N'(1);
        end
      end

      if (running && read_valid == '0 && !drain_phase && (stopping || (drain_done && input_done))) begin
        running  <= 1'b0;
        stopping <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !range_cell[0]) pair_low <= in_data;
  end

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      write_enable[i] = in_fire && cell_valid && range_cell[0] && (line == 2'(i));
    end
  end

  // Drain, beat 0 from lines 0 and 1, beat 1 from lines 2 and 3
  assign pairs_done = cell_valid ? pair : cell_pairs;
  assign drain_done = drain_group == groups;
  assign drain_ready = (group > drain_group) ||
      ((group == drain_group) && (line == 2'd3) && (pairs_done > drain_pair));
  assign read_low = running && !stopping && !stop && !drain_phase && !drain_done &&
      drain_ready && block_space;
  assign read_high = drain_phase;
  assign block_take = read_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_group <= '0;
      drain_pair  <= '0;
      drain_phase <= 1'b0;
      read_valid  <= '0;
      read_phase  <= '0;
    end else if (go) begin
      drain_group <= '0;
      drain_pair  <= '0;
      drain_phase <= 1'b0;
    end else begin
      read_valid <= {read_valid[RAM_RD_LAT-2:0], read_low || read_high};
      read_phase <= {read_phase[RAM_RD_LAT-2:0], read_high};
      if (read_low) drain_phase <= 1'b1;
      if (read_high) begin
        drain_phase <= 1'b0;
        if (drain_pair == cell_pairs - LOG2_N'(1)) begin
          drain_pair  <= '0;
          drain_group <= drain_group + LOG2_N'(1);
        end else begin
          drain_pair <= drain_pair + LOG2_N'(1);
        end
      end
    end
  end

  // Port sharing. A line is read at most every other cycle, and writes are at
  // least two cycles apart, so a held write always retires in the next cycle
  // while its line is idle and never meets a second write.
  logic [LINES-1:0] read_enable;
  logic hold_valid;
  logic [1:0] hold_line;
  logic [LOG2_N-2:0] hold_addr;
  logic [WORD_W-1:0] hold_data;
  logic [LOG2_N-2:0] write_addr;
  logic [WORD_W-1:0] write_data;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      read_enable[i] = (i < 2) ? read_low : read_high;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= (write_enable & read_enable) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if ((write_enable & read_enable) != '0) begin
      hold_line <= line;
      hold_addr <= pair[LOG2_N-2:0];
      hold_data <= {in_data, pair_low};
    end
  end

  assign write_addr = hold_valid ? hold_addr : pair[LOG2_N-2:0];
  assign write_data = hold_valid ? hold_data : {in_data, pair_low};

  for (genvar i = 0; i < LINES; i++) begin : g_line
    logic write;

    assign write = (hold_valid && hold_line == 2'(i)) || (write_enable[i] && !read_enable[i]);

    lip_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_line (
        .clk  (clk),
        .en   (read_enable[i] || write),
        .we   (!read_enable[i]),
        .addr (read_enable[i] ? drain_pair[LOG2_N-2:0] : write_addr),
        .wdata(write_data),
        .rdata(read_data[i])
    );
  end

  assign beat_valid = read_valid[RAM_RD_LAT-1];
  assign beat_last = read_phase[RAM_RD_LAT-1];
  assign beat_data = beat_last ? {read_data[3], read_data[2]} : {read_data[1], read_data[0]};

  assign active = running;

endmodule
