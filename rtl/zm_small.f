-GNUM_ANT=32
-GNUM_LAYER=8
-f rtl/zm_files.f
