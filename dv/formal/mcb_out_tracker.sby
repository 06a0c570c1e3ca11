# Outbound tracker: never two entries for one line

[options]
mode @MODE@
depth @DEPTH@
multiclock off

[engines]
@ENGINE@

[script]
read_slang -I@ROOT@/rtl/include -I@ROOT@/rtl/common @FILES@ --top mcb_out_tracker_formal
prep -top mcb_out_tracker_formal
