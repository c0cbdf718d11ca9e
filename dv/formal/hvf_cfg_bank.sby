[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D HVF_CHANNELS=1024 -D HVF_SUBBANDS=4 -D HVF_MAX_WINDOW=32 -I . hvf_ram_1p.v hvf_cfg_smax.v hvf_cfg_bank.v hvf_cfg_epoch.v hvf_cfg_tbl.v hvf_cfg.v hvf_formal_cfg_chk.sv hvf_formal_cfg_bind.sv --top hvf_cfg
cutpoint t:hvf_ram_1p
prep -top hvf_cfg

[files]
rtl/include/hvf_build.vh
rtl/include/hvf_params.vh
rtl/include/hvf_defs.vh
rtl/include/hvf_regs.vh
rtl/include/hvf_ram_macros.vh
rtl/common/hvf_ram_1p.v
rtl/cfg/hvf_cfg_smax.v
rtl/cfg/hvf_cfg_bank.v
rtl/cfg/hvf_cfg_epoch.v
rtl/cfg/hvf_cfg_tbl.v
rtl/cfg/hvf_cfg.v
dv/checkers/hvf_formal_cfg_chk.sv
dv/checkers/hvf_formal_cfg_bind.sv
