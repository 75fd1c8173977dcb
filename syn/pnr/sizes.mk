# Reduced sizes of the two builds for layout. Both keep every unit, two counter sets of four
# banks on RAM macros (at least 22 windows, so 86 rows of 48 bits or more), the histogrammer,
# the readout store and every macro kind of their full size. The histogrammer, monitoring port,
# readout and register file change little with the parameters and keep each build near 270,000
# cells. Fewer items or input ports take the counter banks below 4,096 bits, so that they become
# flops: synthesis of the stand-alone build at ITEMS=32 and IN_PORTS=2 gave 271,878 cells, 94,126
# of them in the counter engine.
PNR_PARAMS_standalone = ITEMS=64 TERMS=8 PARTS=1 IN_PORTS=4 TW_PORTS=4 ORBIT=256 STANDALONE=1
PNR_PARAMS_central = ITEMS=64 TERMS=8 PARTS=4 IN_PORTS=2 TW_PORTS=4 ORBIT=256 STANDALONE=0
PNR_UTILIZATION_standalone = 35
PNR_UTILIZATION_central = 35
