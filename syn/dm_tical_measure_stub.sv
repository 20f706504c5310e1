// =============================================================================
// dm_tical_measure_stub.sv : sample pass-through for the engine run
// =============================================================================

// Every output is wired from sample bits rather than tied off, so the engine
// and the rounding keep their whole input logic in the netlist.
(* keep_hierarchy *)
module dm_tical_measure
  import dm_pkg::*;
  import dm_tical_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
           dm_sample_if.snk                                          samples,
    input  logic            [         SLICES-1:0]                    rail,
    input  logic                                                     accumulate,
    input  logic                                                     first,
    input  logic                                                     rotate,
    input  logic                                                     decided,
    input  logic            [  TICAL_LEVEL_W-1:0]                    level,
    input  logic            [       SAMPLE_W-1:0]                    sat_level,
    output logic signed     [    TICAL_ACC_W-1:0]                    head_error,
    output logic            [TICAL_MAG_ACC_W-1:0]                    head_magnitude,
    output logic signed     [    TICAL_ACC_W-1:0]                    head_skew,
    output logic            [         SLICES-1:0][TICAL_COUNT_W-1:0] hits
);

  assign head_error     = TICAL_ACC_W'({samples.sample[2], samples.sample[1], samples.sample[0]});
  assign head_magnitude = TICAL_MAG_ACC_W'({samples.sample[5], samples.sample[4], samples.sample[3]});
  assign head_skew      = TICAL_ACC_W'({samples.sample[8], samples.sample[7], samples.sample[6]});

  for (genvar s = 0; s < SLICES; s++) begin : g_hits
    assign hits[s] = TICAL_COUNT_W'({samples.sample[(s+1)%LANES], samples.sample[s]});
  end

endmodule
