// Cavity index width of the build parameter N_CAV.

localparam CAV_W = (N_CAV > 1) ? $clog2(N_CAV) : 1;
