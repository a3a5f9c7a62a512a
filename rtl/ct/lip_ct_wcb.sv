// Write-combining buffer. Four lines are kept in four one-port RAMs of 128-bit
// words. In pass A and S2 a line is one range line (a pulse or a Doppler bin)
// stored as cell pairs, and block (cp, pq) is drained once the fourth line of
// its group has written cell pair cp. In the transposing mode of S1 a stream
// beat is one word of a cell pair, lines 0 and 1 take the even cell pair of
// two and lines 2 and 3 the odd one (split by the parity of the bin), and one
// beat of four cells of a bin is drained once the odd pair has written that
// bin. Either way a slow W channel stalls the input instead of overwriting,
// and a write that meets a drain read on its RAM port waits one cycle in a
// holding register.
module lip_ct_wcb
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic go,
    input logic transpose,
    input logic stop,
    input log2n_t log2_nr,
    input log2n_t log2_np,
    input logic [LOG2_N-1:0] cell_pairs,

    input  logic           in_valid,
    output logic           in_ready,
    input  cplx_t    [1:0] in_data,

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
  logic transposing;

  // Write side. line_index counts input lines (pulses, bins or cell pairs) and
  // position the samples or bins within the line.
  logic [LOG2_N:0] line_index;
  logic [LOG2_N-1:0] position;
  logic [LOG2_N-1:0] position_last;
  logic [LOG2_N:0] lines_total;
  cplx_t pair_low;
  logic [LOG2_N-1:0] group;
  logic [LOG2_N-1:0] pair;
  logic [1:0] line;
  logic [LOG2_N-2:0] word;
  logic [WORD_W-1:0] word_data;
  logic cell_valid;
  logic word_write;
  logic slot_free;
  logic input_done;
  logic in_fire;

  // Drain side
  logic [LOG2_N-1:0] drain_group;
  logic [LOG2_N-1:0] drain_pair;
  logic [LOG2_N-1:0] drain_pair_last;
  logic [LOG2_N-1:0] drain_groups;
  logic drain_phase;
  logic [LOG2_N-1:0] pairs_done;
  logic drain_ready;
  logic drain_done;
  logic read_low;
  logic read_high;
  logic read_line_low;
  logic [RAM_RD_LAT-1:0] read_valid;
  logic [RAM_RD_LAT-1:0] read_phase;
  logic [RAM_RD_LAT-1:0] read_parity;

  logic [LINES-1:0] write_enable;
  logic [LINES-1:0][WORD_W-1:0] read_data;

  logic [LOG2_N:0] n_r;
  logic [LOG2_N:0] n_p;

  assign n_r = (LOG2_N + 1)'(1) << log2_nr;
  assign n_p = (LOG2_N + 1)'(1) << log2_np;

  // Line geometry of the mode
  always_ff @(posedge clk) begin
    if (go) begin
      if (transpose) begin
        position_last <= LOG2_N'(n_p - (LOG2_N + 1)'(1));
        lines_total <= n_r >> 1;
        drain_pair_last <= LOG2_N'(n_p - (LOG2_N + 1)'(1));
        drain_groups <= LOG2_N'(n_r >> 2);
      end else begin
        position_last <= LOG2_N'(n_r - (LOG2_N + 1)'(1));
        lines_total <= n_p;
        drain_pair_last <= cell_pairs - LOG2_N'(1);
        drain_groups <= LOG2_N'(n_p >> 2);
      end
    end
  end

  always_comb begin
    if (transposing) begin
      group = LOG2_N'(line_index >> 1);
      line = {line_index[0], position[0]};
      pair = position;
      word = position[LOG2_N-1:1];
      word_data = {in_data[1], in_data[0]};
      cell_valid = 1'b1;
      word_write = 1'b1;
    end else begin
      group = LOG2_N'(line_index >> 2);
      line = line_index[1:0];
      pair = position >> 1;
      word = pair[LOG2_N-2:0];
      word_data = {in_data[0], pair_low};
      cell_valid = pair < cell_pairs;
      word_write = position[0];
    end
  end

  assign input_done = line_index == lines_total;

  // A word is free once the block of the previous group there has been read.
  // The odd cell pair of a transposing group always finds its words free,
  // because the even pair before it waited for the whole previous group.
  always_comb begin
    logic previous_read;
    previous_read = (group == '0) || (drain_group == group) ||
        ((drain_group + LOG2_N'(1) == group) && (drain_pair > pair));
    slot_free = previous_read || (transposing && line_index[0]);
  end

  assign in_ready = running && (stopping || (!input_done && (!cell_valid || slot_free)));
  assign in_fire = in_valid && in_ready && !stopping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      stopping <= 1'b0;
      transposing <= 1'b0;
      line_index <= '0;
      position <= '0;
    end else if (go) begin
      running <= 1'b1;
      stopping <= 1'b0;
      transposing <= transpose;
      line_index <= '0;
      position <= '0;
    end else begin
      if (running && stop) stopping <= 1'b1;

      if (in_fire) begin
        if (position == position_last) begin
          position <= '0;
          line_index <= line_index + (LOG2_N + 1)'(1);
        end else begin
          position <= position + LOG2_N'(1);
        end
      end

      if (running && read_valid == '0 && !drain_phase && (stopping || (drain_done && input_done))) begin
        running  <= 1'b0;
        stopping <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !position[0]) pair_low <= in_data[0];
  end

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      write_enable[i] = in_fire && cell_valid && word_write && (line == 2'(i));
    end
  end

  // Drain. Pass A and S2 read lines 0 and 1, then 2 and 3, for the two beats
  // of a block. S1 reads one line of each pair in one cycle for its one-beat
  // block and then rests a cycle, which matches the input rate.
  always_comb begin
    if (transposing) begin
      pairs_done  = position;
      drain_ready = (group > drain_group) ||
          ((group == drain_group) && line_index[0] && (pairs_done > drain_pair));
    end else begin
      pairs_done  = cell_valid ? pair : cell_pairs;
      drain_ready = (group > drain_group) ||
          ((group == drain_group) && (line == 2'd3) && (pairs_done > drain_pair));
    end
  end

  assign drain_done = drain_group == drain_groups;
  assign read_low = running && !stopping && !stop && !drain_phase && !drain_done &&
      drain_ready && block_space;
  assign read_high = drain_phase && !transposing;
  assign read_line_low = transposing && drain_pair[0];
  assign block_take = read_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_group <= '0;
      drain_pair  <= '0;
      drain_phase <= 1'b0;
      read_valid  <= '0;
      read_phase  <= '0;
      read_parity <= '0;
    end else if (go) begin
      drain_group <= '0;
      drain_pair  <= '0;
      drain_phase <= 1'b0;
    end else begin
      read_valid  <= {read_valid[RAM_RD_LAT-2:0], read_low || read_high};
      read_phase  <= {read_phase[RAM_RD_LAT-2:0], read_high || (read_low && transposing)};
      read_parity <= {read_parity[RAM_RD_LAT-2:0], read_line_low};
      if (read_low) drain_phase <= 1'b1;
      if (drain_phase) begin
        drain_phase <= 1'b0;
        if (drain_pair == drain_pair_last) begin
          drain_pair  <= '0;
          drain_group <= drain_group + LOG2_N'(1);
        end else begin
          drain_pair <= drain_pair + LOG2_N'(1);
        end
      end
    end
  end

  // Port sharing. A line is read at most every other cycle, so a held write
  // always retires in the next cycle while its line is idle. In pass A and S2
  // writes are at least two cycles apart. In S1 the next write goes to another
  // line, so each line has its own write address and data.
  logic [LINES-1:0] read_enable;
  logic [LOG2_N-2:0] read_addr;
  logic hold_valid;
  logic [1:0] hold_line;
  logic [LOG2_N-2:0] hold_addr;
  logic [WORD_W-1:0] hold_data;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      if (transposing) read_enable[i] = read_low && (i[0] == read_line_low);
      else read_enable[i] = (i < 2) ? read_low : read_high;
    end
  end

  assign read_addr = transposing ? drain_pair[LOG2_N-1:1] : drain_pair[LOG2_N-2:0];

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
      hold_addr <= word;
      hold_data <= word_data;
    end
  end

  for (genvar i = 0; i < LINES; i++) begin : g_line
    logic held;
    logic write;

    assign held  = hold_valid && hold_line == 2'(i);
    assign write = held || (write_enable[i] && !read_enable[i]);

    lip_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_line (
        .clk  (clk),
        .en   (read_enable[i] || write),
        .we   (!read_enable[i]),
        .addr (read_enable[i] ? read_addr : (held ? hold_addr : word)),
        .wdata(held ? hold_data : word_data),
        .rdata(read_data[i])
    );
  end

  // Beat 0 of a block from lines 0 and 1 and beat 1 from lines 2 and 3, or in
  // S1 the even and odd pair of one bin
  always_comb begin
    if (transposing) begin
      beat_data = read_parity[RAM_RD_LAT-1] ? {read_data[3], read_data[1]} :
          {read_data[2], read_data[0]};
    end else begin
      beat_data = read_phase[RAM_RD_LAT-1] ? {read_data[3], read_data[2]} :
          {read_data[1], read_data[0]};
    end
  end

  assign beat_valid = read_valid[RAM_RD_LAT-1];
  assign beat_last = read_phase[RAM_RD_LAT-1];

  assign active = running;

endmodule
