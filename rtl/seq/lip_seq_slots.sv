// Parameter sets of the queue slots in a 1R1W RAM, and the engine that fills
// and reads it one 64-bit row per cycle. A copy writes the staging rows that
// lip_csr returns for each row index into a slot, and a load reads a slot's
// rows into the active parameter bank. The engine runs one copy or one load
// at a time, with waiting copies ahead of a waiting load, so a load never
// sees half a copy and firmware's wait after a copy stays bounded.
module lip_seq_slots
  import lip_pkg::*;
#(
    parameter int SUBMIT_ROWS  = PRM_ROWS,
    parameter int UPDATE_FIRST = PRM_UPDATE_FIRST,
    parameter int UPDATE_ROWS  = PRM_UPDATE_ROWS,
    parameter int LOAD_ROWS    = PRM_ROWS
) (
    input logic clk,
    input logic rst_n,

    // Accepted SUBMIT and UPDATE, in their request cycle
    input logic  submit_copy,
    input slot_t submit_slot,
    input logic  update_copy,
    input slot_t update_slot,

    // Pass-start loads
    input  logic         load_req,
    input  slot_t        load_slot,
    input  logic         load_cancel,
    output logic         load_grant,
    output logic         load_done,
    output logic         bank_we,
    output prm_row_idx_t bank_row,
    output prm_row_t     bank_data,

    // Staging rows from lip_csr
    output prm_row_idx_t copy_row,
    input  prm_row_t     copy_data,
    output logic         copy_busy,

    // Engine state
    output logic                   copy_grant,
    output logic                   copy_update,
    output logic                   copy_last,
    output slot_t                  copy_slot,
    output logic [QUEUE_DEPTH-1:0] copy_pend,
    output logic                   loading,
    output logic                   ram_we,
    output logic [             7:0] ram_waddr,
    output logic                   ram_re,
    output logic [             7:0] ram_raddr
);

  localparam int SLOT_ROWS = 1 << PRM_ROW_BITS;
  localparam prm_row_idx_t LAST_SUBMIT_ROW = prm_row_idx_t'(SUBMIT_ROWS - 1);
  localparam prm_row_idx_t FIRST_UPDATE_ROW = prm_row_idx_t'(UPDATE_FIRST);
  localparam prm_row_idx_t LAST_UPDATE_ROW = prm_row_idx_t'(UPDATE_FIRST + UPDATE_ROWS - 1);
  localparam prm_row_idx_t LAST_LOAD_ROW = prm_row_idx_t'(LOAD_ROWS - 1);

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_COPY,
    ENG_LOAD
  } engine_t;

  engine_t engine;
  slot_t slot;
  prm_row_idx_t row;
  logic update_kind;

  // Requests waiting for the engine
  logic submit_wait;
  slot_t submit_wait_slot;
  logic update_wait;
  slot_t update_wait_slot;

  // Copy write stage
  logic write_valid;
  slot_t write_slot;
  prm_row_idx_t write_row;

  // Load read pipeline, matched to the RAM read latency
  logic [RAM_RD_LAT-1:0] read_valid;
  prm_row_idx_t read_row[RAM_RD_LAT];
  prm_row_t read_data;

  logic copy_rows_done;
  prm_row_idx_t copy_end_row;

  // Grant, copies first
  assign copy_grant = engine == ENG_IDLE && (submit_wait || update_wait);
  assign load_grant = engine == ENG_IDLE && !submit_wait && !update_wait && load_req && !load_cancel;

  // A copy issues its rows and then stays one more cycle for the last write
  assign copy_end_row = update_kind ? LAST_UPDATE_ROW : LAST_SUBMIT_ROW;
  assign copy_rows_done = engine == ENG_COPY && row == copy_end_row + prm_row_idx_t'(1);
  assign copy_last = copy_rows_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine <= ENG_IDLE;
      slot <= '0;
      row <= '0;
      update_kind <= 1'b0;
    end else begin
      unique case (engine)
        ENG_IDLE: begin
          row <= '0;
          if (copy_grant) begin
            engine <= ENG_COPY;
            update_kind <= !submit_wait;
            slot <= submit_wait ? submit_wait_slot : update_wait_slot;
            if (!submit_wait) row <= FIRST_UPDATE_ROW;
          end else if (load_grant) begin
            engine <= ENG_LOAD;
            slot <= load_slot;
          end
        end

        ENG_COPY: begin
          row <= row + prm_row_idx_t'(1);
          if (copy_rows_done) engine <= ENG_IDLE;
        end

        ENG_LOAD: begin
          row <= row + prm_row_idx_t'(1);
          if (load_cancel || row == LAST_LOAD_ROW) engine <= ENG_IDLE;
        end

        default: engine <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_wait <= 1'b0;
      submit_wait_slot <= '0;
      update_wait <= 1'b0;
      update_wait_slot <= '0;
      copy_pend <= '0;
    end else begin
      if (submit_copy) begin
        submit_wait <= 1'b1;
        submit_wait_slot <= submit_slot;
      end else if (copy_grant && submit_wait) begin
        submit_wait <= 1'b0;
      end

      if (update_copy) begin
        update_wait <= 1'b1;
        update_wait_slot <= update_slot;
      end else if (copy_grant && !submit_wait) begin
        update_wait <= 1'b0;
      end

      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (submit_copy && submit_slot == slot_t'(i)) copy_pend[i] <= 1'b1;
        else if (copy_last && !update_kind && slot == slot_t'(i)) copy_pend[i] <= 1'b0;
      end
    end
  end

  assign copy_busy = submit_wait || update_wait || engine == ENG_COPY;
  assign copy_row = row;
  assign copy_update = update_kind;
  assign copy_slot = slot;
  assign loading = engine == ENG_LOAD;

  // Row data from lip_csr arrives a cycle after its index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_slot <= '0;
      write_row <= '0;
    end else begin
      write_valid <= engine == ENG_COPY && !copy_rows_done;
      write_slot <= slot;
      write_row <= row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load_cancel) begin
      read_valid <= '0;
      for (int i = 0; i < RAM_RD_LAT; i++) read_row[i] <= '0;
    end else begin
      read_valid[0] <= engine == ENG_LOAD;
      read_row[0] <= row;
      for (int i = 1; i < RAM_RD_LAT; i++) begin
        read_valid[i] <= read_valid[i-1];
        read_row[i] <= read_row[i-1];
      end
    end
  end

  lip_ram_1r1w #(
      .WIDTH(PRM_ROW_W),
      .DEPTH(QUEUE_DEPTH * SLOT_ROWS)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr({write_slot, write_row}),
      .wdata(copy_data),
      .re   (engine == ENG_LOAD),
      .raddr({slot, row}),
      .rdata(read_data)
  );

  assign bank_we = read_valid[RAM_RD_LAT-1];
  assign bank_row = read_row[RAM_RD_LAT-1];
  assign bank_data = read_data;
  assign load_done = bank_we && bank_row == LAST_LOAD_ROW;

  assign ram_we = write_valid;
  assign ram_waddr = {write_slot, write_row};
  assign ram_re = engine == ENG_LOAD;
  assign ram_raddr = {slot, row};

endmodule
