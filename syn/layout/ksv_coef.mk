# At 64 sets of 72 bits the data RAM of each way tiles onto three fakeram7_64x25, a macro
# that the full build does not use, so its LEF and Liberty files are added here.
KSV_MACROS += fakeram7_64x25
