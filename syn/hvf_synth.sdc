source [file join [file dirname [info script]] hvf.sdc]

# the synchronized reset is one unbuffered net until placement, so its
# recovery and removal checks are left to the layout
set_false_path -to [all_registers -async_pins]
