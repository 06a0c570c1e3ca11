# M27 against the original FIFO

# Every mcb_fifo register resets to zero, so zero initial values are the reset state. The write
# buffer, output queue and RAM rows start at zero in both designs. Out-of-range selects are tied to
# zero in both after mapping to gates, so each out_data bit is proved on its own.
[gold]
read_verilog -sv @ROOT@/rtl/common/mcb_fifo.v @ROOT@/rtl/common/mcb_ram_sp.v
chparam -set WIDTH @WIDTH@ -set DEPTH @DEPTH@ mcb_fifo
prep -flatten -top mcb_fifo
memory_map
opt_clean
setundef -zero -init
techmap
opt -fast
setundef -zero

[gate]
read_verilog -sv @MUTANT@ @ROOT@/rtl/common/mcb_ram_sp.v
chparam -set WIDTH @WIDTH@ -set DEPTH @DEPTH@ mcb_fifo
prep -flatten -top mcb_fifo
memory_map
opt_clean
setundef -zero -init
techmap
opt -fast
setundef -zero

# Compare the ports only, so the buffers and their control are proved as one sequential partition
[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match in_valid
gold-match in_ready
gold-match in_data
gold-match out_valid
gold-match out_ready
gold-match out_data
gold-match count

[strategy pdr]
use sby
depth 4
xprop off
engine abc pdr
