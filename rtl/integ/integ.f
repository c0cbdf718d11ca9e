rtl/integ/hvf_integ.v
