// Ordering rules of one channel's writes. A status word may be sent only
// when no sample burst of its slot in the same geometry waits for a response,
// and the last finished count may move to c only when no status write that
// carries c waits. In the CS build a write covers the strobed lanes of a group
// of four slots. While a channel finishes pulses of an earlier geometry, the
// testbench sets it in previous, and a write inside its areas belongs to it.
module tb_ingest_order
  import lip_pkg::*;
#(
    parameter bit CS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input ingest_cfg_t cfg,
    lip_wr_if.axi wr,
    input logic [31:0] last_count,
    input logic last_valid
);

  typedef struct {
    int id;
    bit status;
    int slot;
    int group;
    bit [3:0] lanes;
    addr_t addr;
    ingest_cfg_t geometry;
    bit count_known;
    logic [31:0] count;
  } write_t;

  ingest_cfg_t previous;
  bit previous_valid;

  write_t issued[$];
  write_t pending[$];
  int next_id;
  bit first_beat = 1;
  int violations;
  int status_checks;
  logic [31:0] last_seen;

  function automatic bit is_status(addr_t addr, ingest_cfg_t geometry);
    return addr >= geometry.status_base
        && addr < geometry.status_base + (addr_t'(8) << geometry.log2_slots);
  endfunction

  function automatic bit is_ring(addr_t addr, ingest_cfg_t geometry);
    return addr >= geometry.ring_base
        && addr < geometry.ring_base + (addr_t'(4) << (geometry.log2_nr + geometry.log2_slots));
  endfunction

  function automatic ingest_cfg_t geometry_of(addr_t addr);
    if (previous_valid && (is_ring(addr, previous) || is_status(addr, previous))) return previous;
    return cfg;
  endfunction

  function automatic bit same_geometry(ingest_cfg_t a, ingest_cfg_t b);
    return a.log2_nr == b.log2_nr && a.log2_slots == b.log2_slots && a.ring_base == b.ring_base
        && a.status_base == b.status_base;
  endfunction

  // A status write carries count c once its beat is sent. A CS beat keeps the
  // group's first count, and its strobes name the lanes.
  function automatic bit carries(write_t entry, logic [31:0] count);
    if (!entry.status || !entry.count_known) return 1'b0;
    if (CS) return entry.count == {count[31:2], 2'b00} && entry.lanes[count[1:0]];
    return entry.count == count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      issued.delete();
      pending.delete();
      first_beat = 1;
    end else begin
      if (wr.b_valid) void'(pending.pop_front());

      if (last_valid && last_count !== last_seen) begin
        foreach (pending[i]) begin
          if (carries(pending[i], last_count)) begin
            $display("ERROR %0t count %h reported before its status word response", $time,
                     last_count);
            violations++;
          end
        end
      end
      last_seen <= last_count;

      if (wr.aw_valid && wr.aw_ready) begin
        write_t entry;
        ingest_cfg_t geometry;
        geometry = geometry_of(wr.aw_addr);
        entry.id = next_id++;
        entry.geometry = geometry;
        entry.status = is_status(wr.aw_addr, geometry);
        entry.slot = entry.status ? -1
            : int'((wr.aw_addr - geometry.ring_base) >> (geometry.log2_nr + 2));
        entry.addr = wr.aw_addr;
        entry.group = entry.status ? int'((wr.aw_addr - geometry.status_base) >> 5)
            : int'(((wr.aw_addr - geometry.ring_base)
                    & ((addr_t'(8) << geometry.log2_slots) - 1)) >> 5);
        entry.lanes = '0;
        entry.count_known = 1'b0;
        entry.count = '0;
        issued.push_back(entry);
        pending.push_back(entry);
      end

      // The strobed lane of a status beat names its slot
      if (wr.w_valid && wr.w_ready && CS) begin
        bit [3:0] lanes;
        for (int lane = 0; lane < 4; lane++) lanes[lane] = wr.w_strb[8*lane];
        if (issued[0].status) begin
          status_checks++;
          foreach (pending[i]) begin
            if (!pending[i].status && pending[i].group == issued[0].group && same_geometry(
                    pending[i].geometry, issued[0].geometry
                ) && (pending[i].lanes & lanes) != '0) begin
              $display("ERROR %0t status of group %0d lanes %b sent before its blocks' responses",
                       $time, issued[0].group, lanes);
              violations++;
            end
          end
        end
        foreach (pending[i]) begin
          if (pending[i].id == issued[0].id) begin
            pending[i].lanes = lanes;
            if (issued[0].status) begin
              for (int lane = 3; lane >= 0; lane--) begin
                if (lanes[lane]) begin
                  pending[i].count = wr.w_data[64*lane+:32] - 32'(lane);
                  pending[i].count_known = 1'b1;
                end
              end
            end
          end
        end
        void'(issued.pop_front());
      end else if (wr.w_valid && wr.w_ready) begin
        if (first_beat && issued[0].status) begin
          int slot;
          slot = -1;
          for (int lane = 0; lane < 4; lane++) begin
            if (wr.w_strb[8*lane])
              slot = int'((issued[0].addr + addr_t'(8 * lane)
                           - issued[0].geometry.status_base) >> 3);
          end
          status_checks++;
          foreach (pending[i]) begin
            if (!pending[i].status && pending[i].slot == slot && same_geometry(
                    pending[i].geometry, issued[0].geometry
                )) begin
              $display("ERROR %0t status word of slot %0d sent before its samples' responses",
                       $time, slot);
              violations++;
            end
            if (pending[i].id == issued[0].id) begin
              pending[i].slot = slot;
              pending[i].count = wr.w_data[32*issued[0].addr[4:2]+:32];
              pending[i].count_known = 1'b1;
            end
          end
        end
        first_beat = wr.w_last;
        if (wr.w_last) void'(issued.pop_front());
      end
    end
  end

endmodule
