# FIFO against a mutated copy

# Every register of the RAM store resets to zero, so zero initial values are the reset state, and the write
# buffer and output queue start at zero in both designs. The RAM is replaced by its port contract
# (mcb_ram_sp_contract.v), whose bus and read data become ports of both designs.
[gold]
read_verilog -sv @ROOT@/rtl/common/mcb_onehot_mux.v @ROOT@/rtl/common/mcb_fifo.v @ROOT@/dv/formal/mcb_ram_sp_contract.v
chparam -set WIDTH @WIDTH@ -set DEPTH @DEPTH@ mcb_fifo
prep -flatten -top mcb_fifo
expose -input w:g_ram.ram_rdata
expose w:g_ram.u_ram.core_bus
delete c:g_ram.u_ram.u_core
opt_clean
setundef -zero -init

[gate]
read_verilog -sv @ROOT@/rtl/common/mcb_onehot_mux.v @MUTANT@ @ROOT@/dv/formal/mcb_ram_sp_contract.v
chparam -set WIDTH @WIDTH@ -set DEPTH @DEPTH@ mcb_fifo
prep -flatten -top mcb_fifo
expose -input w:g_ram.ram_rdata
expose w:g_ram.u_ram.core_bus
delete c:g_ram.u_ram.u_core
opt_clean
setundef -zero -init

# Match the ports only, so the buffers and their control are proved as one sequential partition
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
gold-match g_ram.ram_rdata
gold-match g_ram.u_ram.core_bus

[strategy pdr]
use sby
depth 4
engine abc pdr
