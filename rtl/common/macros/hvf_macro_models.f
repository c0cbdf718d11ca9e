rtl/common/macros/hvf_model_sram.v
rtl/common/macros/hvf_model_regfile.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_256x34.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram_256x128.v
rtl/common/macros/fakeram_256x64.v
rtl/common/macros/fakeram_512x8.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
