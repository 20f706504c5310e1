# =============================================================================
# m092.eqy : default of the transmit register array index
# =============================================================================
# Both designs start from their reset state and are read through the flat
# wrapper of the synthesis flow at width 32. Only the ports and the
# registers are matched, because the index net itself differs. The proof
# shows that no register and no output sees that difference.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv rtl/if/dm_tx_csr_if.sv rtl/tx/dm_tx_regs_bank.sv rtl/tx/dm_tx_regs.sv syn/dm_tx_regs_wrap.sv --top dm_tx_regs_wrap -G LANES=32
prep -top dm_tx_regs_wrap
flatten
opt_clean -purge
sim -clock clk -resetn presetn -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv rtl/if/dm_tx_csr_if.sv rtl/tx/dm_tx_regs_bank.sv build/mutants/m092/rtl/tx/dm_tx_regs.sv syn/dm_tx_regs_wrap.sv --top dm_tx_regs_wrap -G LANES=32
prep -top dm_tx_regs_wrap
flatten
opt_clean -purge
sim -clock clk -resetn presetn -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match /^(clk|rst_n|presetn|psel|penable|pwrite|paddr|pwdata|pstrb|pprot)$/
gold-match /^(prdata|pready|pslverr|irq|csr_.*)$/
gold-match /_q$/

[strategy sby]
use sby
engine abc pdr
