# Left column of pv_intra against the rule of mutant row 14
# Run from dv/mutants/proofs with: sby -f -d ../../../build/mutants/14_left 14_left.sby

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pv_pkg.sv pv_s3_pkg.sv pv_cabac_tables_pkg.sv pv_syn_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv pv_ram_1r1w.sv pv_intra_pred.sv pv_intra_i4.sv pv_intra_i8.sv pv_intra_skip.sv pv_intra_sad.sv pv_syn_mvp.sv pv_intra_bins.sv pv_intra_pcm.sv pv_intra_nbr.sv pv_intra_rec.sv pv_intra.sv 14_left_env.sv --top pv_intra_left_env
prep -top pv_intra_left_env

[files]
14_left_env.sv
../../../rtl/pv_pkg.sv
../../../rtl/pv_s3_pkg.sv
../../../rtl/pv_cabac_tables_pkg.sv
../../../rtl/pv_syn_pkg.sv
../../../rtl/sim/fakeregfile_128x64.sv
../../../rtl/sim/fakeregfile_64x64.sv
../../../rtl/sim/fakeregfile_32x46.sv
../../../rtl/pv_ram_1r1w.sv
../../../rtl/pv_intra_pred.sv
../../../rtl/pv_intra_i4.sv
../../../rtl/pv_intra_i8.sv
../../../rtl/pv_intra_skip.sv
../../../rtl/pv_intra_sad.sv
../../../rtl/pv_syn_mvp.sv
../../../rtl/pv_intra_bins.sv
../../../rtl/pv_intra_pcm.sv
../../../rtl/pv_intra_nbr.sv
../../../rtl/pv_intra_rec.sv
../../../rtl/pv_intra.sv
