// =============================================================================
// dm_target_if.sv : adapted target scale, alpha and beta toward the loops
// =============================================================================

interface dm_target_if;

  import dm_pkg::*;

  logic        [SCALE_W-1:0]  scale;    // L, integer part of LA
  logic        [ALPHA_W-1:0]  alpha;    // integer part of AA, 256 is 1.0
  logic signed [ BETA_W-1:0]  beta;     // BA >>> 8, 0 in a four-state build
  logic                       acquire;  // acquisition gear, larger steps

  modport adapt(output scale, output alpha, output beta, output acquire);
  modport unit(input scale, input alpha, input beta, input acquire);

endinterface
