// Ordering rules of one channel's writes. A status word may be sent only
// when no sample burst of its slot waits for a response, and the last
// finished count may move to c only when no status write of c's slot waits.
// In the CS build a write covers the strobed lanes of a group of four slots.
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
  } write_t;

  write_t issued[$];
  write_t pending[$];
  int next_id;
  bit first_beat = 1;
  int violations;
  int status_checks;
  logic [31:0] last_seen;

  function automatic bit is_status(addr_t addr);
    return addr >= cfg.status_base && addr < cfg.status_base + (addr_t'(8) << cfg.log2_slots);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      issued.delete();
      pending.delete();
      first_beat = 1;
    end else begin
      if (wr.b_valid) void'(pending.pop_front());

      if (last_valid && last_count !== last_seen) begin
        int slot;
        slot = int'(last_count & ((32'd1 << cfg.log2_slots) - 1));
        foreach (pending[i]) begin
          if (pending[i].status && (CS ? pending[i].group == slot / 4 && pending[i].lanes[slot%4]
                                        : pending[i].slot == slot)) begin
            $display("ERROR %0t count %h reported before its status word response", $time,
                     last_count);
            violations++;
          end
        end
      end
      last_seen <= last_count;

      if (wr.aw_valid && wr.aw_ready) begin
        write_t entry;
        entry.id = next_id++;
        entry.status = is_status(wr.aw_addr);
        entry.slot = entry.status ? -1 : int'((wr.aw_addr - cfg.ring_base) >> (cfg.log2_nr + 2));
        entry.addr = wr.aw_addr;
        entry.group = entry.status ? int'((wr.aw_addr - cfg.status_base) >> 5)
            : int'(((wr.aw_addr - cfg.ring_base) & ((addr_t'(8) << cfg.log2_slots) - 1)) >> 5);
        entry.lanes = '0;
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
            if (!pending[i].status && pending[i].group == issued[0].group
                && (pending[i].lanes & lanes) != '0) begin
              $display("ERROR %0t status of group %0d lanes %b sent before its blocks' responses",
                       $time, issued[0].group, lanes);
              violations++;
            end
          end
        end
        foreach (pending[i]) if (pending[i].id == issued[0].id) pending[i].lanes = lanes;
        void'(issued.pop_front());
      end else if (wr.w_valid && wr.w_ready) begin
        if (first_beat && issued[0].status) begin
          int slot;
          slot = -1;
          for (int lane = 0; lane < 4; lane++) begin
            if (wr.w_strb[8*lane])
              slot = int'((issued[0].addr + addr_t'(8 * lane) - cfg.status_base) >> 3);
          end
          status_checks++;
          foreach (pending[i]) begin
            if (!pending[i].status && pending[i].slot == slot) begin
              $display("ERROR %0t status word of slot %0d sent before its samples' responses",
                       $time, slot);
              violations++;
            end
            if (pending[i].id == issued[0].id) pending[i].slot = slot;
          end
        end
        first_beat = wr.w_last;
        if (wr.w_last) void'(issued.pop_front());
      end
    end
  end

endmodule
