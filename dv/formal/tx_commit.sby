[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top dm_tx_commit_formal dm_pkg.sv dm_tx_pkg.sv dm_tx_csr_if.sv dm_tx_regs_bank.sv dm_tx_regs.sv dm_tx_commit_formal.sv
prep -top dm_tx_commit_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_tx_pkg.sv
../../rtl/if/dm_tx_csr_if.sv
../../rtl/tx/dm_tx_regs_bank.sv
../../rtl/tx/dm_tx_regs.sv
dm_tx_commit_formal.sv
