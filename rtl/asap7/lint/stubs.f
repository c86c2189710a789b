// PDK macro and cell stubs for linting rtl/tv_top_syn.f
rtl/asap7/lint/fakeram7_64x256.v
rtl/asap7/lint/fakeram7_256x32.v
rtl/asap7/lint/fakeram7_256x34.v
rtl/asap7/lint/fakeram7_256x256.v
rtl/asap7/lint/fakeregfile_128x64.v
rtl/asap7/lint/ICGx1_ASAP7_75t_R.v
