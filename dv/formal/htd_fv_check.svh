// -----------------------------------------------------------------------------
// htd_fv_check.svh : simulation action of a proof property
// -----------------------------------------------------------------------------

`ifndef HTD_FV_CHECK_SVH
`define HTD_FV_CHECK_SVH

// The prover takes no action blocks, while simulation counts every check.
`ifdef FORMAL
`define HTD_FV_COUNT(name)
`else
`define HTD_FV_COUNT(name) \
  htd_sva_tally::hit({scope, name}); \
  else htd_sva_tally::fail({scope, name})
`endif

`endif
