# CSR range-read default, design against mutant M30
read_slang -I@ROOT@/rtl/include -I@ROOT@/rtl/common @ROOT@/rtl/fabric/mcb_csr.v @MUTANT@ -G NUM_LINKS=@LINKS@ --top mcb_csr --top mcb_csr_mutant
proc
opt_clean
equiv_make mcb_csr mcb_csr_mutant equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
