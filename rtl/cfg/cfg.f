rtl/cfg/hvf_cfg_smax.v
rtl/cfg/hvf_cfg_bank.v
rtl/cfg/hvf_cfg_epoch.v
rtl/cfg/hvf_cfg_tbl.v
rtl/cfg/hvf_cfg.v
