-GNUM_ANT=64
-GNUM_LAYER=16
-f rtl/zm_files.f
