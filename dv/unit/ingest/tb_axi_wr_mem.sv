// AXI write slave with byte memory, random backpressure and latency, and
// error responses for bursts that write chosen bytes
module tb_axi_wr_mem
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    lip_wr_if.axi wr
);

  typedef struct {
    addr_t addr;
    int beats;
  } burst_t;

  typedef struct {
    resp_t  resp;
    longint due;
  } response_t;

  byte unsigned mem[addr_t];
  bit error_byte[addr_t];

  // Allowed write windows, checked on every strobed byte
  addr_t window_lo[$];
  addr_t window_hi[$];

  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int latency_min = 20;
  int latency_max = 120;

  int bursts_done;
  int violations;
  longint cycle;

  burst_t aw_queue[$];
  response_t b_queue[$];
  int w_beat;
  bit w_error;
  addr_t w_addr[$];
  beat_t w_data[$];
  strb_t w_strb[$];

  function automatic bit in_window(addr_t addr);
    foreach (window_lo[i]) if (addr >= window_lo[i] && addr < window_hi[i]) return 1;
    return 0;
  endfunction

  function automatic int outstanding();
    return aw_queue.size() + b_queue.size();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      w_addr.delete();
      w_data.delete();
      w_strb.delete();
      w_beat  = 0;
      w_error = 0;
      wr.aw_ready <= 1'b0;
      wr.w_ready  <= 1'b0;
      wr.b_valid  <= 1'b0;
      wr.b_resp   <= RESP_OKAY;
    end else begin
      if (wr.aw_valid && wr.aw_ready) begin
        aw_queue.push_back('{addr: wr.aw_addr, beats: int'(wr.aw_len) + 1});
      end

      if (wr.w_valid && wr.w_ready) begin
        addr_t beat_addr;
        beat_addr = aw_queue[0].addr + addr_t'(w_beat * BEAT_BYTES);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (wr.w_strb[i] && error_byte.exists(beat_addr + addr_t'(i))) w_error = 1;
        end
        w_addr.push_back(beat_addr);
        w_data.push_back(wr.w_data);
        w_strb.push_back(wr.w_strb);
        if (wr.w_last != (w_beat == aw_queue[0].beats - 1)) begin
          $display("ERROR mem: w_last on beat %0d of %0d", w_beat, aw_queue[0].beats);
          violations++;
        end
        w_beat++;
        if (wr.w_last) begin
          foreach (w_addr[b]) begin
            for (int i = 0; i < BEAT_BYTES; i++) begin
              if (w_strb[b][i]) begin
                if (!in_window(w_addr[b] + addr_t'(i))) begin
                  $display("ERROR mem: write outside the ring and status areas at %h",
                           w_addr[b] + addr_t'(i));
                  violations++;
                end
                if (!w_error) mem[w_addr[b]+addr_t'(i)] = w_data[b][8*i+:8];
              end
            end
          end
          b_queue.push_back('{resp: w_error ? RESP_SLVERR : RESP_OKAY,
                            due: cycle + longint'($urandom_range(latency_max, latency_min))});
          void'(aw_queue.pop_front());
          w_addr.delete();
          w_data.delete();
          w_strb.delete();
          w_beat  = 0;
          w_error = 0;
          bursts_done++;
        end
      end

      // Responses in order, never earlier than the one before
      wr.b_valid <= 1'b0;
      if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        wr.b_valid <= 1'b1;
        wr.b_resp  <= b_queue[0].resp;
        void'(b_queue.pop_front());
      end

      wr.aw_ready <= ($urandom_range(99) < aw_ready_pct) && (aw_queue.size() < 8);
      wr.w_ready  <= ($urandom_range(99) < w_ready_pct) && (aw_queue.size() > 0);
    end
  end

endmodule
