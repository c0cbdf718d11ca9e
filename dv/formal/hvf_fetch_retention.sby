[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D HVF_CHANNELS=1024 -D HVF_SUBBANDS=4 -D HVF_MAX_WINDOW=32 -I . hvf_fifo.v hvf_ram_1r1w.v hvf_fetch_rob.v hvf_formal_rob_chk.sv hvf_formal_rob_top.sv --top hvf_formal_rob_top
cutpoint t:hvf_ram_1r1w
prep -top hvf_formal_rob_top

[files]
rtl/include/hvf_build.vh
rtl/include/hvf_params.vh
rtl/include/hvf_defs.vh
rtl/include/hvf_ram_macros.vh
rtl/common/hvf_fifo.v
rtl/common/hvf_ram_1r1w.v
rtl/fetch/hvf_fetch_rob.v
dv/checkers/hvf_formal_rob_chk.sv
dv/formal/hvf_formal_rob_top.sv
