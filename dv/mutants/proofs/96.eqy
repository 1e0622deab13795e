# Chroma row of the prediction rows with bit 3 set
# The generator takes a chroma row from row bits 2 to 0 alone, and the row goes nowhere else,
# so setting bit 3 on a chroma row changes no output. The units that never see the row are
# kept as black boxes.

[gold]
read_slang -DSYNTHESIS {gold}/pv_pkg.sv {gold}/pv_s3_pkg.sv {gold}/pv_cabac_tables_pkg.sv {gold}/pv_syn_pkg.sv {gold}/sim/fakeregfile_128x64.sv {gold}/sim/fakeregfile_64x64.sv {gold}/sim/fakeregfile_32x46.sv {gold}/pv_ram_1r1w.sv {gold}/pv_intra_pred.sv {gold}/pv_intra_i4.sv {gold}/pv_intra_i8.sv {gold}/pv_intra_skip.sv {gold}/pv_intra_sad.sv {gold}/pv_syn_mvp.sv {gold}/pv_intra_bins.sv {gold}/pv_intra_pcm.sv {gold}/pv_intra_nbr.sv {gold}/pv_intra_rec.sv {gold}/pv_intra.sv --top pv_intra
blackbox pv_intra_i4 pv_intra_i8 pv_intra_skip pv_intra_sad pv_intra_nbr pv_intra_rec pv_ram_1r1w
prep -top pv_intra

[gate]
read_slang -DSYNTHESIS {gate}/pv_pkg.sv {gate}/pv_s3_pkg.sv {gate}/pv_cabac_tables_pkg.sv {gate}/pv_syn_pkg.sv {gate}/sim/fakeregfile_128x64.sv {gate}/sim/fakeregfile_64x64.sv {gate}/sim/fakeregfile_32x46.sv {gate}/pv_ram_1r1w.sv {gate}/pv_intra_pred.sv {gate}/pv_intra_i4.sv {gate}/pv_intra_i8.sv {gate}/pv_intra_skip.sv {gate}/pv_intra_sad.sv {gate}/pv_syn_mvp.sv {gate}/pv_intra_bins.sv {gate}/pv_intra_pcm.sv {gate}/pv_intra_nbr.sv {gate}/pv_intra_rec.sv {gate}/pv_intra.sv --top pv_intra
blackbox pv_intra_i4 pv_intra_i8 pv_intra_skip pv_intra_sad pv_intra_nbr pv_intra_rec pv_ram_1r1w
prep -top pv_intra

[strategy sat]
use sat
depth 5
