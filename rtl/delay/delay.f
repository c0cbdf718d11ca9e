rtl/delay/hvf_delay.v
