// Tarvisio-KWS synthesis build for ASAP7
+define+TV_ASAP7_MACROS
-f rtl/tv_top.f
rtl/asap7/tv_ram_sp_macro.v
rtl/asap7/tv_ram_1r1w_macro.v
