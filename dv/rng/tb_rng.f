-F ../../rtl/rng/rng.f
../../rtl/usd/cw_usd_disc.v
../checkers/cw_rng_checker.sv
rng_env_pkg.sv
tb_rng.sv
