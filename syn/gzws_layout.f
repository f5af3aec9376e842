+define+GZWS_NUM_WARPS=4
+define+GZWS_WARP_WIDTH=32
+define+GZWS_NUM_LANES=2
+define+GZWS_NUM_BANKS=2
+define+GZWS_NUM_COLLECTORS=2
+define+GZWS_NUM_REGS=16
+define+GZWS_STACK_DEPTH=8
