`verilator_config

// Coverage builds

// The gate optimizer copies the parity of the whole code word into the correction term of
// every data bit. For a cell-wide word that makes the top-level model about five times larger
// and runs the C++ compiler out of memory, so the two terms are kept as variables.
public_flat_rd -module "lbs_secded_dec" -var "parity_odd"
public_flat_rd -module "lbs_secded_dec" -var "syndrome"
