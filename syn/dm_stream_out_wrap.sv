// =============================================================================
// dm_stream_out_wrap.sv : flat-port wrapper of the output stream
// =============================================================================

module dm_stream_out_wrap
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            beat_valid,
    input  logic                            beat_mlse,
    input  logic [             2*LANES-1:0] beat_data,
    input  logic [               LANES-1:0] beat_rel,
    input  logic                            csr_lane_en,
    input  logic                            csr_out_en,
    input  logic                            csr_locked,
    input  logic                            csr_drop_clear,
    output logic [           OUT_OCC_W-1:0] csr_out_occupancy,
    output logic [             COUNT_W-1:0] csr_out_drops,
    output logic                            csr_out_drop,
    output logic                            csr_out_active,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic [             2*LANES-1:0] m_axis_tdata,
    output logic [LANES+TUSER_STATUS_W-1:0] m_axis_tuser
);

  dm_beat_if #(.LANES(LANES)) beat ();
  dm_csr_if csr ();

  assign beat.valid     = beat_valid;
  assign beat.mlse      = beat_mlse;
  assign beat.data      = beat_data;
  assign beat.rel       = beat_rel;

  assign csr.lane_en    = csr_lane_en;
  assign csr.out_en     = csr_out_en;
  assign csr.locked     = csr_locked;
  assign csr.drop_clear = csr_drop_clear;

  dm_stream_out #(
      .LANES(LANES)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .csr          (csr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser)
  );

  assign csr_out_occupancy = csr.out_occupancy;
  assign csr_out_drops     = csr.out_drops;
  assign csr_out_drop      = csr.out_drop;
  assign csr_out_active    = csr.out_active;

endmodule
