[tasks]
forward_0 forward
forward_1 forward
forward_2 forward
forward_3 forward
forward_4 forward
forward_5 forward
forward_6 forward
forward_7 forward
forward_8 forward
forward_9 forward
forward_10 forward
forward_11 forward
forward_12 forward
forward_13 forward
forward_14 forward
forward_15 forward
backward_0 backward
backward_1 backward
backward_2 backward
backward_3 backward
backward_4 backward
backward_5 backward
backward_6 backward
backward_7 backward
backward_8 backward
backward_9 backward
backward_10 backward
backward_11 backward
backward_12 backward
backward_13 backward
backward_14 backward
backward_15 backward

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
forward_0: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=0 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_1: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=1 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_2: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=2 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_3: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=3 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_4: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=4 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_5: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=5 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_6: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=6 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_7: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=7 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_8: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=8 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_9: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=9 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_10: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=10 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_11: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=11 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_12: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=12 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_13: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=13 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_14: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=14 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
forward_15: read_slang -D FORMAL -G BACKWARD=0 -G TARGET=15 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_0: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=0 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_1: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=1 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_2: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=2 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_3: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=3 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_4: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=4 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_5: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=5 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_6: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=6 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_7: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=7 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_8: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=8 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_9: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=9 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_10: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=10 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_11: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=11 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_12: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=12 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_13: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=13 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_14: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=14 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
backward_15: read_slang -D FORMAL -G BACKWARD=1 -G TARGET=15 orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_acs.sv orm_formal_acs.sv --top orm_formal_acs
prep -top orm_formal_acs

[files]
../rtl/pkg/orm_pkg.sv
../rtl/pkg/orm_preamble.svh
../rtl/bcjr/orm_bcjr_pkg.sv
../rtl/bcjr/orm_bcjr_acs.sv
orm_formal_acs.sv
