// ============================================================================
// tb_vec.svh : store entries held by vector ops
// ============================================================================

// Vector ops accepted and not yet answered, per pipeline. An op retires a
// cycle or two before its response, so the count can only exceed the store
// entries that vector ops hold.
int vec_held[2];
int vec_held_peak[2];
bit vec_limit_seen;

// Lane classes seen since the previous cycle
bit [VCOV_CLASSES-1:0] vec_class_seen;
int                    vec_class_last[VCOV_CLASSES];

function automatic void vec_sample();
  for (int p = 0; p < 2; p++) begin
    vec_held[p] = model.n_vec_acc[p] - model.n_vec_rsp[p];
    if (vec_held[p] > vec_held_peak[p]) vec_held_peak[p] = vec_held[p];
  end
  vec_limit_seen = (vec_held[0] >= 96 || vec_held[1] >= 96);
  for (int c = 0; c < VCOV_CLASSES; c++) begin
    vec_class_seen[c] = (vec_cov_count[c] != vec_class_last[c]);
    vec_class_last[c] = vec_cov_count[c];
  end
endfunction

function automatic void vec_peak_clear();
  vec_held_peak = '{0, 0};
endfunction
