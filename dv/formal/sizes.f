-GNUM_WARPS=4
-GWARP_WIDTH=8
-GNUM_LANES=4
-GNUM_BANKS=2
-GNUM_COLLECTORS=2
-GNUM_REGS=16
-GSTACK_DEPTH=8
