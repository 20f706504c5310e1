// =============================================================================
// dm_ffe_wrap.sv : flat-port wrapper of the FFE
// =============================================================================

module dm_ffe_wrap
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   presetn,
    input  logic                                   samples_valid,
    input  logic        [ LANES-1:0][SAMPLE_W-1:0] samples_sample,
    output logic                                   ffe_out_valid,
    output logic        [ LANES-1:0][     Y_W-1:0] ffe_out_y,
    input  logic                                   host_wr_shadow,
    input  logic                                   host_wr_staging,
    input  logic        [CURSOR_W:0]               host_wr_index,
    input  logic        [COEF_W-1:0]               host_wr_data,
    input  logic                                   host_commit,
    input  logic                                   host_publish,
    input  logic        [PRESET_INDEX_W-1:0]       host_publish_index,
    input  logic        [PRESET_INDEX_W-1:0]       host_preset_sel,
    input  logic                                   host_owner_wr,
    input  coef_owner_e                            host_owner_req,
    output coef_owner_e                            host_owner,
    output logic                                   host_pending,
    output commit_src_e                            host_last_src,
    output logic        [      15:0]               host_commit_count,
    output logic                                   host_commit_done,
    output coef_set_t                              host_active,
    output coef_set_t                              host_shadow,
    output coef_set_t                              host_staging,
    output coef_set_t                              host_preset,
    input  logic                                   loops_adapt_wr,
    input  logic        [CURSOR_W:0]               loops_adapt_index,
    input  logic        [COEF_W-1:0]               loops_adapt_data,
    input  logic                                   loops_adapt_commit,
    input  logic                                   loops_adapt_enable,
    input  logic                                   loops_seq_preset,
    input  logic                                   loops_seq_shadow,
    input  logic        [PRESET_INDEX_W-1:0]       loops_seq_index,
    input  logic                                   loops_seq_hold,
    output coef_owner_e                            loops_owner,
    output logic                                   loops_commit_done,
    output commit_src_e                            loops_commit_src,
    output logic                                   loops_adapt_cancel,
    output logic                                   loops_reload,
    output coef_set_t                              loops_active
);

  dm_sample_if #(.LANES(LANES)) samples ();
  dm_ffe_if #(.LANES(LANES)) ffe_out ();
  dm_coef_host_if host ();
  dm_coef_if loops ();

  assign samples.valid      = samples_valid;
  assign samples.sample     = samples_sample;

  assign host.wr_shadow     = host_wr_shadow;
  assign host.wr_staging    = host_wr_staging;
  assign host.wr_index      = host_wr_index;
  assign host.wr_data       = host_wr_data;
  assign host.commit        = host_commit;
  assign host.publish       = host_publish;
  assign host.publish_index = host_publish_index;
  assign host.preset_sel    = host_preset_sel;
  assign host.owner_wr      = host_owner_wr;
  assign host.owner_req     = host_owner_req;

  assign loops.adapt_wr     = loops_adapt_wr;
  assign loops.adapt_index  = loops_adapt_index;
  assign loops.adapt_data   = loops_adapt_data;
  assign loops.adapt_commit = loops_adapt_commit;
  assign loops.adapt_enable = loops_adapt_enable;
  assign loops.seq_preset   = loops_seq_preset;
  assign loops.seq_shadow   = loops_seq_shadow;
  assign loops.seq_index    = loops_seq_index;
  assign loops.seq_hold     = loops_seq_hold;

  dm_ffe #(
      .LANES(LANES)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .samples(samples),
      .ffe_out(ffe_out),
      .host   (host),
      .loops  (loops)
  );

  assign ffe_out_valid      = ffe_out.valid;
  assign ffe_out_y          = ffe_out.y;

  assign host_owner         = host.owner;
  assign host_pending       = host.pending;
  assign host_last_src      = host.last_src;
  assign host_commit_count  = host.commit_count;
  assign host_commit_done   = host.commit_done;
  assign host_active        = host.active;
  assign host_shadow        = host.shadow;
  assign host_staging       = host.staging;
  assign host_preset        = host.preset;

  assign loops_owner        = loops.owner;
  assign loops_commit_done  = loops.commit_done;
  assign loops_commit_src   = loops.commit_src;
  assign loops_adapt_cancel = loops.adapt_cancel;
  assign loops_reload       = loops.reload;
  assign loops_active       = loops.active;

endmodule
