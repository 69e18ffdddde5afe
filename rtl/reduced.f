-f rtl/slv.f
-GNUM_HOSTS=2
-GNUM_MPORTS=2
-GTRK_ENTRIES=64
-GDBUF_SLOTS=64
-GDBUF_BANKS=2
-GSF_SETS=64
-GBIT_ENTRIES=8
-GRWD_RESERVE=4
