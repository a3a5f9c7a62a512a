// Pipeline latencies of lip_fft, in enable ticks
package lip_fft_pkg;

  import lip_pkg::*;

  // Twiddle index, quadrant, ROM and output registers
  localparam int TWIDDLE_LAT = 4;

  // Address register, write register and RAM read of the output buffer
  localparam int REORDER_LAT = 3;

  function automatic bit stage_has_twiddle(int m);
    return (m % 2 == 0) && (m >= 2);
  endfunction

  function automatic int stage_latency(int m);
    return (1 << m) + FP_ADD_LAT + (stage_has_twiddle(m) ? CMUL_LAT : 0);
  endfunction

  // Ticks from the first sample at the pipeline input to the same line at the input of stage m
  function automatic int stage_offset(int m, int log2_n);
    int offset = 0;
    for (int s = m + 1; s < log2_n; s++) offset += stage_latency(s);
    return offset;
  endfunction

  function automatic int sdf_latency(int log2_n);
    return stage_offset(-1, log2_n);
  endfunction

  // First input sample to first output sample of the same line
  function automatic int total_latency(int log2_n);
    return sdf_latency(log2_n) + (1 << log2_n) + REORDER_LAT;
  endfunction

endpackage
