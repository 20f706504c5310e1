// =============================================================================
// files.f : TI-ADC calibration unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/tical/dm_tical_pkg.sv
rtl/if/dm_sample_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_cal_if.sv
rtl/if/dm_tical_csr_if.sv
rtl/ingress/dm_ingress_correct.sv
rtl/ingress/dm_ingress_los.sv
rtl/ingress/dm_ingress.sv
rtl/tical/dm_tical_measure.sv
rtl/tical/dm_tical_engine.sv
rtl/tical/dm_tical.sv
rtl/checkers/dm_ingress_checker.sv
rtl/checkers/dm_ingress_bind.sv
rtl/checkers/dm_tical_checker.sv
rtl/checkers/dm_tical_bind.sv
dv/unit/tical/tb_tical.sv
dv/unit/tical/tical_model.c
dv/unit/tical/tical_dpi.c
dv/model/dm_chan.c
