# One task per pair of frame classes (fast 15, write 16, read and step 96), so every stream of a
# task has the same length bound. Depth reaches 9 crossings past the last frame bit at two cycles per
# crossing, and a command is never accepted more than 7 crossings after the last 1 on the line.
# Pairs with a write are split on the crossing of the flipped bit.
[tasks]
ff
fw
fr
wf
rf
rr
wr_1
wr_2
wr_3
rw_1
rw_2
rw_3
ww_1
ww_2
ww_3
ww_4
ww_5
ww_6

[options]
mode bmc
ff: depth 92
fw: depth 204
fr: depth 140
wf: depth 204
rf: depth 140
rr: depth 188
wr_1: depth 252
wr_2: depth 252
wr_3: depth 252
rw_1: depth 252
rw_2: depth 252
rw_3: depth 252
ww_1: depth 316
ww_2: depth 316
ww_3: depth 316
ww_4: depth 316
ww_5: depth 316
ww_6: depth 316
multiclock off

[engines]
abc bmc3

[script]
ff: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=15 -G KINDS_SECOND=15
fw: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=15 -G KINDS_SECOND=16
fr: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=15 -G KINDS_SECOND=96
wf: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=15
rf: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=96 -G KINDS_SECOND=15
rr: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=96 -G KINDS_SECOND=96
wr_1: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=96 -G FLIP_MAX=40
wr_2: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=96 -G FLIP_MIN=41 -G FLIP_MAX=79
wr_3: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=96 -G FLIP_MIN=80
rw_1: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=96 -G KINDS_SECOND=16 -G FLIP_MAX=45
rw_2: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=96 -G KINDS_SECOND=16 -G FLIP_MIN=46 -G FLIP_MAX=80
rw_3: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=96 -G KINDS_SECOND=16 -G FLIP_MIN=81
ww_1: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MAX=35
ww_2: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MIN=36 -G FLIP_MAX=72
ww_3: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MIN=73 -G FLIP_MAX=105
ww_4: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MIN=106 -G FLIP_MAX=123
ww_5: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MIN=124 -G FLIP_MAX=140
ww_6: read_slang -F cmd_rx_formal.f -G KINDS_FIRST=16 -G KINDS_SECOND=16 -G FLIP_MIN=141
prep -top ulm_cmd_rx_formal

[files]
../../../rtl/common/ulm_pkg.sv
../../../rtl/common/ulm_ctx_if.sv
../../../rtl/common/ulm_fast_if.sv
../../../rtl/common/ulm_reg_if.sv
../../../rtl/common/ulm_vote3.sv
../../../rtl/common/ulm_tmr_copy.sv
../../../rtl/common/ulm_tmr_reg.sv
../../../rtl/cmd_rx/ulm_cmd_fast_dec.sv
../../../rtl/cmd_rx/ulm_cmd_rx.sv
ulm_cmd_stream.sv
ulm_cmd_rx_formal.sv
cmd_rx_formal.f
