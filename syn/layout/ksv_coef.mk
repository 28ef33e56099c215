# At 32 sets the data RAM of each way tiles onto six fakeram_32x46, a macro that the
# full build does not use, so its LEF and Liberty files are added here.
KSV_MACROS += fakeram_32x46
