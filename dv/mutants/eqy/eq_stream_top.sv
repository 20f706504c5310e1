// =============================================================================
// eq_stream_top.sv : flat-port harness of the output stream for eqy
// =============================================================================

module eq_stream_top
  import dm_pkg::*;
#(
    parameter int LANES = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             beat_valid,
    input  logic                             beat_mlse,
    input  logic [            2*LANES-1:0]   beat_data,
    input  logic [              LANES-1:0]   beat_rel,
    input  logic                             lane_en,
    input  logic                             out_en,
    input  logic                             locked,
    input  logic                             drop_clear,
    input  logic                             tready,
    output logic                             tvalid,
    output logic [            2*LANES-1:0]   tdata,
    output logic [LANES+TUSER_STATUS_W-1:0]  tuser,
    output logic [          OUT_OCC_W-1:0]   occupancy,
    output logic [            COUNT_W-1:0]   drops,
    output logic                             drop,
    output logic                             active
);

  dm_beat_if #(.LANES(LANES)) beat ();
  dm_csr_if csr ();

  assign beat.valid     = beat_valid;
  assign beat.mlse      = beat_mlse;
  assign beat.data      = beat_data;
  assign beat.rel       = beat_rel;
  assign csr.lane_en    = lane_en;
  assign csr.out_en     = out_en;
  assign csr.locked     = locked;
  assign csr.drop_clear = drop_clear;

  dm_stream_out #(
      .LANES(LANES)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .csr          (csr),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser)
  );

  assign occupancy = csr.out_occupancy;
  assign drops     = csr.out_drops;
  assign drop      = csr.out_drop;
  assign active    = csr.out_active;

endmodule
