// Framing and header classification of one digitizer channel. Beats pass a
// skid buffer and two pipeline stages. Stage 1 finds headers and forms the
// count differences and slot offsets, stage 2 classifies the header against
// the expected count and the release point, so samples behind a header keep
// flowing while it is decided.
module lip_ingest_hdr
  import lip_pkg::*;
  import lip_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          enable,
    input log2n_t                        log2_nr,
    input logic       [SLOT_INDEX_W-1:0] slot_mask,
    input area_base_t                    ring_base,
    input area_base_t                    status_base,
    input logic       [            31:0] gap_limit,
    input logic       [            31:0] dup_window,
    input logic       [            31:0] release_pt,

    input  logic        tvalid,
    output logic        tready,
    input  logic [31:0] tdata,
    input  logic        tlast,

    output logic           item_valid,
    input  logic           item_ready,
    output item_t          item,
    output ring_geometry_t header_geometry
);

  typedef enum logic [1:0] {
    FRAME_DISCARD,
    FRAME_HEADER,
    FRAME_BODY,
    FRAME_OFF
  } frame_state_t;

  typedef struct packed {
    ring_geometry_t geometry;
    logic cut;
    logic enabled;
    logic last;
    logic [31:0] data;
  } beat_in_t;

  frame_state_t frame_state;
  logic fall_pending;
  beat_in_t skid_in;
  beat_in_t beat;
  logic beat_valid;
  logic beat_ready;

  logic stage1_valid;
  logic stage1_ready;
  item_kind_t stage1_kind;
  logic stage1_last;
  logic [31:0] stage1_data;
  logic [31:0] stage1_expect;
  logic [31:0] stage1_ahead;
  logic [31:0] stage1_behind;
  logic [31:0] stage1_room;
  logic [SLOT_OFFSET_W-1:0] stage1_slot_offset;
  logic [SLOT_INDEX_W+2:0] stage1_status_offset;

  logic stage2_ready;
  logic [31:0] expect_count;
  logic have_expect;

  logic load_header;
  logic load_sample;
  logic load_cut;
  logic load_stage1;
  logic header_hazard;
  header_class_t header_class;

  // A disabled cycle is remembered until the next accepted beat, which
  // carries it as its cut bit. The skid can stay full for the whole time
  // ENABLE is 0, so a cut taken from the live ENABLE alone would be lost.
  always_ff @(posedge clk) begin
    if (!rst_n) fall_pending <= 1'b0;
    else if (!enable) fall_pending <= 1'b1;
    else if (tvalid && tready) fall_pending <= 1'b0;
  end

  // Input skid. Each beat takes the ring geometry of its own acceptance cycle,
  // because a header can wait in the skid through a disable, a geometry
  // write and the next enable while the pipeline is stalled.
  assign skid_in = '{
          geometry: '{log2_nr, slot_mask, ring_base, status_base},
          cut: fall_pending || !enable,
          enabled: enable,
          last: tlast,
          data: tdata
      };

  lip_skid #(
      .WIDTH($bits(beat_in_t))
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tvalid),
      .in_ready(tready),
      .in_data(skid_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat)
  );

  // Stage 1 loads. A disable sends a cut marker down the pipeline, which ends
  // a pulse in progress and clears the expected count in order with the beats.
  // It goes ahead of the first beat accepted after the fall, and an enabled
  // beat behind it is then taken in FRAME_OFF, which discards through tlast.
  assign stage1_ready  = !stage1_valid || stage2_ready;
  assign header_hazard = stage1_valid && (stage1_kind == ITEM_HEADER);

  always_comb begin
    load_header = 1'b0;
    load_sample = 1'b0;
    load_cut = 1'b0;
    beat_ready = 1'b0;
    if ((frame_state == FRAME_HEADER || frame_state == FRAME_BODY)
        && (beat_valid ? beat.cut : (fall_pending || !enable))) begin
      load_cut   = stage1_ready;
      beat_ready = stage1_ready && beat_valid && !beat.enabled;
    end else if (beat_valid) begin
      if (!beat.enabled || frame_state == FRAME_DISCARD || frame_state == FRAME_OFF) begin
        beat_ready = 1'b1;
      end else if (frame_state == FRAME_HEADER) begin
        load_header = stage1_ready && !header_hazard;
        beat_ready  = load_header;
      end else begin
        load_sample = stage1_ready;
        beat_ready  = stage1_ready;
      end
    end
  end

  assign load_stage1 = load_header || load_sample || load_cut;

  // Framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state <= FRAME_DISCARD;
    end else begin
      case (frame_state)
        FRAME_DISCARD: begin
          if (beat_valid && !beat.enabled) frame_state <= FRAME_OFF;
          else if (beat_valid && beat.last) frame_state <= FRAME_HEADER;
        end
        FRAME_HEADER: begin
          if (load_cut) frame_state <= FRAME_OFF;
          else if (load_header && !beat.last) frame_state <= FRAME_BODY;
        end
        FRAME_BODY: begin
          if (load_cut) frame_state <= FRAME_OFF;
          else if (load_sample && beat.last) frame_state <= FRAME_HEADER;
        end
        default: begin
          if (beat_valid && beat.enabled) frame_state <= beat.last ? FRAME_HEADER : FRAME_DISCARD;
        end
      endcase
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else if (stage1_ready) begin
      stage1_valid <= load_stage1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_stage1) begin
      stage1_kind <= load_cut ? ITEM_CUT : (load_header ? ITEM_HEADER : ITEM_SAMPLE);
      stage1_last <= beat.last;
      stage1_data <= beat.data;
      stage1_expect <= expect_count;
      stage1_ahead <= beat.data - expect_count;
      stage1_behind <= expect_count - beat.data;
      stage1_room <= beat.data - release_pt;
      stage1_slot_offset <= slot_offset(
          beat.data[SLOT_INDEX_W-1:0], beat.geometry.slot_mask, beat.geometry.log2_nr
      );
      stage1_status_offset <= status_offset(beat.data[SLOT_INDEX_W-1:0], beat.geometry.slot_mask);
    end
    // Headers of two enable periods always have a cut between them, so one
    // register serves the header in stage 1 and the one waiting at the output
    if (load_header) header_geometry <= beat.geometry;
  end

  // Stage 2 classification
  always_comb begin
    if (!have_expect || stage1_ahead == '0) header_class = CLASS_WRITE;
    else if (stage1_ahead <= gap_limit) header_class = CLASS_GAP;
    else if (!stage1_ahead[31]) header_class = CLASS_RESYNC;
    else if (stage1_behind <= dup_window) header_class = CLASS_DUPLICATE;
    else header_class = CLASS_RESYNC;
  end

  assign stage2_ready = !item_valid || item_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid   <= 1'b0;
      have_expect  <= 1'b0;
      expect_count <= '0;
    end else if (stage2_ready) begin
      item_valid <= stage1_valid;
      if (stage1_valid && stage1_kind == ITEM_CUT) begin
        have_expect <= 1'b0;
      end else if (stage1_valid && stage1_kind == ITEM_HEADER
                   && header_class != CLASS_DUPLICATE) begin
        have_expect  <= 1'b1;
        expect_count <= stage1_data + 32'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_ready && stage1_valid) begin
      item.kind <= stage1_kind;
      item.last <= stage1_last;
      item.data <= stage1_data;
      item.header_class <= header_class;
      item.room <= has_room(stage1_room, header_geometry.slot_mask);
      item.expect_count <= stage1_expect;
      item.gap <= stage1_ahead;
      item.slot_addr <= area_start(header_geometry.ring_base) + AXI_ADDR_W'(stage1_slot_offset);
      item.status_addr <= area_start(
          header_geometry.status_base
      ) + AXI_ADDR_W'(stage1_status_offset);
    end
  end

endmodule
