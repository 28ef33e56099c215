# At 32 sets of 32 bits the data RAM of each way sits on one fakeram_32x46, a macro that
# the full build does not use, so its LEF and Liberty files are added here.
KSV_MACROS += fakeram_32x46
