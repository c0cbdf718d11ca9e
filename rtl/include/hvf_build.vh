`ifndef HVF_BUILD_VH
`define HVF_BUILD_VH

`ifndef HVF_CHANNELS
`define HVF_CHANNELS 4096
`endif

`ifndef HVF_SUBBANDS
`define HVF_SUBBANDS 16
`endif

`ifndef HVF_MAX_WINDOW
`define HVF_MAX_WINDOW 1024
`endif

`ifndef HVF_AXI_ADDR_WIDTH
`define HVF_AXI_ADDR_WIDTH 40
`endif

`endif
