[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D HVF_CHANNELS=1024 -D HVF_SUBBANDS=4 -D HVF_MAX_WINDOW=32 -I . hvf_cfg_smax.v hvf_formal_cfg_smax_chk.sv hvf_formal_cfg_smax_bind.sv --top hvf_cfg_smax
prep -top hvf_cfg_smax

[files]
rtl/include/hvf_build.vh
rtl/include/hvf_params.vh
rtl/cfg/hvf_cfg_smax.v
dv/checkers/hvf_formal_cfg_smax_chk.sv
dv/checkers/hvf_formal_cfg_smax_bind.sv
