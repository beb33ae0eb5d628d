// -----------------------------------------------------------------------------
// htd_hd_if.sv : hard-decision output stream interface
// -----------------------------------------------------------------------------

interface htd_hd_if (
  input logic clk
);

  logic        tvalid;
  logic        tready = 1'b0;
  logic [31:0] tdata;
  logic        tlast;
  logic        tuser;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid;
    input tdata;
    input tlast;
    input tuser;
  endclocking

endinterface
