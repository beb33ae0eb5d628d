// -----------------------------------------------------------------------------
// htd_fv_flow_bounds.sv : load proof costs shared with the take proof
// -----------------------------------------------------------------------------

package htd_fv_flow_bounds;

  import htd_pkg::*;

  // TVALID fairness of the load proof, high at least once in BEAT_GAP cycles
  localparam int BEAT_GAP = 2;

  // seed unit cycles for P_MAX segments of L_MAX positions, eight a cycle
  localparam int SECTION_BEATS_MAX = (K_MAX + LANES - 1) / LANES;
  localparam int SEED_MAX = (L_MAX + 6) / 8 + (P_MAX - 1) * ((L_MAX + 7) / 8);

  // Costs of the load measure. A body beat waits for TVALID and for a write
  // cycle between reads, a tail also for the seed of the block ahead of it,
  // and the finisher for the seed of its own block.
  localparam int TAIL_COST = SEED_MAX + 5;
  localparam int FIN_COST = SEED_MAX + 3;

  function automatic int beat_cost(input int beat_gap);
    return beat_gap + 3;
  endfunction

  // A taken job waits for the rest of the block in assembly (a whole block,
  // or the four queued beats once the next block is framed), the block
  // framed ahead of it and its own block.
  function automatic int load_bound(input int beat_gap);
    return 1 + beat_cost(beat_gap) * (6 * SECTION_BEATS_MAX + 4) + 3 * TAIL_COST + FIN_COST;
  endfunction

endpackage
