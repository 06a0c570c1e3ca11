# Link layer: no message lost, repeated or reordered across a faulty channel

[options]
mode @MODE@
depth @DEPTH@
multiclock off

[engines]
@ENGINE@

[script]
read_slang -I@ROOT@/rtl/include -I@ROOT@/rtl/common @FILES@ --top mcb_link_formal
prep -top mcb_link_formal

# Cut the model to the bits the properties see. The harness drives every message bit that does not
# identify a message as zero, so bit-level constant folding leaves about 2,000 flops of the datapath.
flatten
peepopt
opt -full
wreduce
peepopt
opt -full
memory_map -formal
opt -full
techmap
opt -fast
opt -full
