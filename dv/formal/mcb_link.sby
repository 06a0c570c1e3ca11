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
