// -----------------------------------------------------------------------------
// htd_fv_rules.sv : descriptor and segmentation rules for the harnesses
// -----------------------------------------------------------------------------

package htd_fv_rules;

  import htd_pkg::*;

  localparam int P_CANDIDATES = 5;

  // P = 2^p fits when K / P is an even integer of at least L_MIN
  function automatic logic siso_fits(input logic [K_W-1:0] k, input int p);
    return ((1 << p) <= P_MAX) && ((k & K_W'((2 << p) - 1)) == '0) && ((32'(k) >> p) >= L_MIN);
  endfunction

  function automatic logic siso_found(input logic [K_W-1:0] k);
    logic found;
    found = 1'b0;
    for (int p = 0; p < P_CANDIDATES; p++) begin
      found |= siso_fits(k, p);
    end
    return found;
  endfunction

  // the largest fitting SISO count
  function automatic logic [P_LOG2_W-1:0] siso_log2(input logic [K_W-1:0] k);
    logic [P_LOG2_W-1:0] best;
    best = '0;
    for (int p = 0; p < P_CANDIDATES; p++) begin
      if (siso_fits(k, p)) begin
        best = P_LOG2_W'(p);
      end
    end
    return best;
  endfunction

  function automatic logic k_valid(input logic [K_W-1:0] k);
    return (32'(k) >= K_MIN) && (32'(k) <= K_MAX) && (k[2:0] == '0) && siso_found(k) &&
        ((32'(k) >> siso_log2(k)) <= L_MAX);
  endfunction

  function automatic logic desc_valid(input htd_desc_t d, input bit early_stop_en);
    logic qpp_ok;
    logic ctrl_ok;
    logic crc_ok;
    qpp_ok = d.f1[0] && !d.f2[0] && (d.f1 < d.k) && (d.f2 < d.k);
    ctrl_ok = (d.iter_limit >= 4'd1) && (32'(d.iter_limit) <= ITER_MAX) && (d.scale >= 5'd1)
           && (32'(d.scale) <= SCALE_MAX);
    crc_ok = !(early_stop_en && d.es_en && !d.crc_poly[0]);
    return k_valid(d.k) && qpp_ok && ctrl_ok && crc_ok;
  endfunction

  // segment length, window count and pairs of the last window
  function automatic logic job_shape_ok(input htd_job_t job);
    int p;
    int l;
    int nwin;
    p    = int'(siso_log2(job.desc.k));
    l    = int'(job.desc.k) >> p;
    nwin = (l + WIN - 1) / WIN;
    return (int'(job.p_log2) == p) && (int'(job.l) == l) && (int'(job.nwin) == nwin)
        && (int'(job.last_pairs) == (l - WIN * (nwin - 1)) / 2);
  endfunction

endpackage
