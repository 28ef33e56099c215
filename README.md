# Kanazawa-SpMV

R1CS witness engine: a sparse matrix-vector multiplier over a run-time odd modulus of 64 to 255 bits.

## Known issues

None recorded yet.
