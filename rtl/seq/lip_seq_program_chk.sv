// Pass program of each build, for the sequencer checkers and the sequencer proof
package lip_seq_program_chk;
  import lip_pkg::*;

  function automatic pass_t program_first(int build);
    return (build == BUILD_CS) ? PASS_T : PASS_R;
  endfunction

  function automatic pass_t program_last(int build);
    return (build == BUILD_CS) ? PASS_S3 : PASS_D;
  endfunction

  // PASS_NONE stands before the first pass of a job and after its last
  function automatic pass_t program_next(pass_t current, int build);
    unique case (current)
      PASS_NONE: return program_first(build);
      PASS_R:  return PASS_A;
      PASS_A:  return PASS_W;
      PASS_W:  return PASS_B;
      PASS_B:  return PASS_C;
      PASS_C:  return PASS_D;
      PASS_T:  return PASS_S1;
      PASS_S1: return PASS_S2;
      PASS_S2: return PASS_S3;
      default: return PASS_NONE;
    endcase
  endfunction

endpackage
