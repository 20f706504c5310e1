# =============================================================================
# m070.eqy : reset value of the histogram clear sweep
# =============================================================================
# Both designs start from their reset state. Every register and RAM word is
# matched except sweep_q, which the start command loads before the clear reads
# it. state_q is bound into the partition that reads sweep_q, so abc pdr sees
# that the sweep drives the RAM only in the clear state. The histogram is read
# at 4 lanes to keep the run short.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/monitor/dm_monitor_pkg.sv rtl/common/dm_ram_1r1w.sv rtl/monitor/dm_monitor_hist.sv --top dm_monitor_hist -G LANES=4
prep -top dm_monitor_hist
memory_map
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/monitor/dm_monitor_pkg.sv rtl/common/dm_ram_1r1w.sv build/mutants/m070/rtl/monitor/dm_monitor_hist.sv --top dm_monitor_hist -G LANES=4
prep -top dm_monitor_hist
memory_map
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
gold-nomatch sweep_q

[collect *]
bind state_q

[strategy sby]
use sby
engine abc pdr
