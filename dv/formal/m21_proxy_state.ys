# Proxy entry error flag at allocation, design against mutant M21, with the mutated flag itself unmatched
read_slang -I@ROOT@/rtl/include -I@ROOT@/rtl/common @ROOT@/rtl/proxy/mcb_in_proxy_state.v @MUTANT@ @ROOT@/rtl/common/mcb_rr_pick.v -G ENTRIES=@ENTRIES@ --top mcb_in_proxy_state --top mcb_in_proxy_state_mutant
proc
opt_clean
equiv_make -blacklist @BLACKLIST@ mcb_in_proxy_state mcb_in_proxy_state_mutant equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
