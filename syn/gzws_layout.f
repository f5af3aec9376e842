+define+GZWS_NUM_WARPS=4
+define+GZWS_WARP_WIDTH=32
+define+GZWS_NUM_LANES=8
+define+GZWS_NUM_BANKS=4
+define+GZWS_NUM_COLLECTORS=4
+define+GZWS_NUM_REGS=64
+define+GZWS_STACK_DEPTH=8
