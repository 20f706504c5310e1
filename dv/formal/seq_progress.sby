[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_seq_progress_formal dm_pkg.sv dm_decision_if.sv dm_csr_if.sv dm_loop_csr_if.sv dm_target_if.sv dm_coef_if.sv dm_level_host_if.sv dm_phase_if.sv dm_seq_if.sv dm_seq_lock.sv dm_seq_rank.sv dm_seq.sv dm_seq_progress_formal.sv
prep -top dm_seq_progress_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/if/dm_decision_if.sv
../../rtl/if/dm_csr_if.sv
../../rtl/if/dm_loop_csr_if.sv
../../rtl/if/dm_target_if.sv
../../rtl/if/dm_coef_if.sv
../../rtl/if/dm_level_host_if.sv
../../rtl/if/dm_phase_if.sv
../../rtl/if/dm_seq_if.sv
../../rtl/seq/dm_seq_lock.sv
../../rtl/seq/dm_seq_rank.sv
../../rtl/seq/dm_seq.sv
dm_seq_progress_formal.sv
