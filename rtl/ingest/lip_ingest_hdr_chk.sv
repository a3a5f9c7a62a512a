`ifndef SYNTHESIS
// Cut markers of one channel's header stage against the framing of the beats
// it accepted
module lip_ingest_hdr_chk (
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic tvalid,
    input logic tready,
    input logic tlast,
    input logic beat_valid,
    input logic beat_ready,
    input logic stage1_ready,
    input logic cut_marker
);

  typedef enum logic [1:0] {
    INPUT_DISCARD,
    INPUT_HEADER,
    INPUT_BODY,
    INPUT_OFF
  } input_state_t;

  localparam int DUE_DEPTH = 4;

  // Framing of the accepted beats, and the number of beats accepted before
  // each fall that met a header or a pulse
  input_state_t input_state;
  logic [7:0] accepted;
  logic [7:0] taken;
  logic [7:0] due[DUE_DEPTH];
  logic [1:0] due_head;
  logic [1:0] due_tail;
  logic [2:0] due_count;
  logic fall_in_frame;
  logic [7:0] due_next;
  logic cut_owed;

  // A fall between packets owes a cut as well, because the marker clears the
  // expected count. It can be cut in its own cycle when no beat waits in the skid.
  assign fall_in_frame = !enable && (input_state == INPUT_HEADER || input_state == INPUT_BODY);
  assign due_next = (due_count != '0) ? due[due_head] : accepted;
  assign cut_owed = (due_count != '0 || fall_in_frame) && taken == due_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_state <= INPUT_DISCARD;
      accepted <= '0;
      taken <= '0;
      due_head <= '0;
      due_tail <= '0;
      due_count <= '0;
    end else begin
      if (tvalid && tready) accepted <= accepted + 8'd1;
      if (beat_valid && beat_ready) taken <= taken + 8'd1;

      if (!enable) input_state <= INPUT_OFF;
      else if (tvalid && tready) begin
        case (input_state)
          INPUT_HEADER, INPUT_BODY: input_state <= tlast ? INPUT_HEADER : INPUT_BODY;
          default: input_state <= tlast ? INPUT_HEADER : INPUT_DISCARD;
        endcase
      end

      if (fall_in_frame) begin
        due[due_tail] <= accepted;
        due_tail <= due_tail + 2'd1;
      end
      if (cut_marker) due_head <= due_head + 2'd1;
      due_count <= due_count + 3'(fall_in_frame) - 3'(cut_marker);
    end
  end

  // A fall of ENABLE with a header or pulse open is followed by its cut, in
  // the first cycle that stage 1 can take it after the beats accepted before
  // the fall
  a_fall_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut_owed && stage1_ready |-> cut_marker);

  a_cut_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n) cut_marker |-> cut_owed);

  a_due_room :
  assert property (@(posedge clk) disable iff (!rst_n) fall_in_frame |-> due_count < 3'(DUE_DEPTH));

  fall_cut_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cut_owed && !stage1_ready && enable);

endmodule

bind lip_ingest_hdr lip_ingest_hdr_chk u_hdr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .tvalid(tvalid),
    .tready(tready),
    .tlast(tlast),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .stage1_ready(stage1_ready),
    .cut_marker(load_cut)
);
`endif
