// Types shared by the lip_ingest submodules
package lip_ingest_pkg;
  import lip_pkg::*;

  localparam int SAMPLES_PER_BEAT = 8;
  localparam int SLOT_INDEX_W = 20;
  localparam int SLOT_OFFSET_W = SLOT_INDEX_W + LOG2_N_MAX + 2;
  localparam int FLAGS_W = 4;
  localparam int MAX_BURST = PAGE_BYTES / BEAT_BYTES;

  typedef logic [FLAGS_W-1:0] flags_t;

  // Ring and status bases are 64-byte aligned
  localparam int BASE_ALIGN_W = 6;
  typedef logic [AXI_ADDR_W-1:BASE_ALIGN_W] area_base_t;

  // Ring geometry of a pulse, taken with its header
  typedef struct packed {
    log2n_t log2_nr;
    logic [SLOT_INDEX_W-1:0] slot_mask;
    area_base_t ring_base;
    area_base_t status_base;
  } ring_geometry_t;

  // Items from the header pipeline to the slot writer
  typedef enum logic [1:0] {
    ITEM_HEADER,
    ITEM_SAMPLE,
    ITEM_CUT
  } item_kind_t;

  typedef enum logic [1:0] {
    CLASS_WRITE,
    CLASS_GAP,
    CLASS_RESYNC,
    CLASS_DUPLICATE
  } header_class_t;

  typedef struct packed {
    item_kind_t kind;
    logic last;
    logic [31:0] data;
    header_class_t header_class;
    logic room;
    logic [31:0] expect_count;
    logic [31:0] gap;
    addr_t slot_addr;
    addr_t status_addr;
  } item_t;

  // Burst of buffered beats, pushed with its final beat
  typedef struct packed {
    addr_t addr;
    axi_len_t len;
    logic slot_last;
  } burst_t;

  // One finished pulse, in pulse order
  typedef struct packed {
    logic dropped;
    logic [31:0] count;
    flags_t flags;
    addr_t status_addr;
  } record_t;

  // CS build: four pulses of a group, one lane each
  localparam int LANES = 4;
  localparam int LANE_BYTES = BEAT_BYTES / LANES;

  typedef logic [LANES-1:0] lanes_t;

  // Group handed from the gather to the drain
  typedef struct packed {
    logic [31:0] base;
    logic [1:0] top_lane;
    lanes_t written;
    lanes_t zero;
    logic follow;
    count_t [LANES-1:0] length;
    flags_t [LANES-1:0] flags;
  } group_t;

  // Status of a finished group walk, in group order
  typedef struct packed {
    logic [31:0] base;
    logic [31:0] last_count;
    lanes_t written;
    flags_t [LANES-1:0] flags;
    addr_t status_addr;
  } group_record_t;

  // One block beat of a group
  typedef struct packed {
    addr_t addr;
    beat_t data;
    strb_t strb;
    logic  group_last;
  } block_beat_t;

  function automatic addr_t area_start(area_base_t base);
    return {base, BASE_ALIGN_W'(0)};
  endfunction

  // Slot and status byte offsets of a pulse count
  function automatic logic [SLOT_OFFSET_W-1:0] slot_offset(
      logic [SLOT_INDEX_W-1:0] count, logic [SLOT_INDEX_W-1:0] slot_mask, log2n_t log2_nr);
    logic [SLOT_OFFSET_W-1:0] index;
    index = SLOT_OFFSET_W'(count & slot_mask);
    return index << (5'(log2_nr) + 5'd2);
  endfunction

  function automatic logic [SLOT_INDEX_W+2:0] status_offset(logic [SLOT_INDEX_W-1:0] count,
                                                            logic [SLOT_INDEX_W-1:0] slot_mask);
    return {count & slot_mask, 3'b000};
  endfunction

  // A pulse may be written when it is less than a ring ahead of the release
  // point, or behind it
  function automatic logic has_room(logic [31:0] ahead, logic [SLOT_INDEX_W-1:0] slot_mask);
    return ((ahead & ~32'(slot_mask)) == '0) || ahead[31];
  endfunction

endpackage
