// Cover points that span units
module lip_top_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       active,
    input logic       active_channel,
    input logic [1:0] abort,
    input logic [1:0] chan_jobs,
    input logic [8:0] reads_in_flight,
    input logic       job_done
);

  // Channel whose job was queued behind an abort of the other one
  logic survivor_valid;
  logic survivor;
  logic abort_deep;

  assign abort_deep = active && abort[active_channel] && reads_in_flight >= 9'd128 &&
      chan_jobs[!active_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      survivor_valid <= 1'b0;
      survivor <= 1'b0;
    end else if (abort_deep) begin
      survivor_valid <= 1'b1;
      survivor <= !active_channel;
    end else if (job_done && active_channel == survivor) begin
      survivor_valid <= 1'b0;
    end
  end

  top_abort_128_reads: cover property (@(posedge clk) disable iff (!rst_n) abort_deep);
  top_abort_other_job_done: cover property (@(posedge clk) disable iff (!rst_n)
      survivor_valid && job_done && active_channel == survivor);

endmodule

bind lip_top lip_top_cov u_top_cov (
    .clk(clk),
    .rst_n(rst_n),
    .active(job.active),
    .active_channel(u_seq.active_channel),
    .abort(job.abort),
    .chan_jobs(job.chan_jobs),
    .reads_in_flight(u_ct.u_rd.reads_in_flight),
    .job_done(job.job_done)
);
