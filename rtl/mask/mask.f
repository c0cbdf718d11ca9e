rtl/mask/hvf_mask_delay.v
rtl/mask/hvf_mask_mul.v
rtl/mask/hvf_mask_tree.v
rtl/mask/hvf_mask_acc.v
rtl/mask/hvf_mask_var.v
rtl/mask/hvf_mask_median.v
rtl/mask/hvf_mask_div.v
rtl/mask/hvf_mask_pass1.v
rtl/mask/hvf_mask_sum.v
rtl/mask/hvf_mask_arrival.v
rtl/mask/hvf_mask_pass2.v
rtl/mask/hvf_mask.v
