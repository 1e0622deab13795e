# Chroma row of the prediction rows with bit 3 set
# The generator takes a chroma row from row bits 2 to 0 alone, and the row goes nowhere else,
# so setting bit 3 on a chroma row changes no output. The units that never see the row are
# kept as black boxes.
# The row and the chroma flag of the generator are left unmatched, so that each partition
# of the generator registers takes the row from the slot counters through the changed line.

[gold]
read_slang -DSYNTHESIS {gold}/pv_pkg.sv {gold}/pv_s3_pkg.sv {gold}/pv_cabac_tables_pkg.sv {gold}/pv_syn_pkg.sv {gold}/sim/fakeregfile_128x64.sv {gold}/sim/fakeregfile_64x64.sv {gold}/sim/fakeregfile_32x46.sv {gold}/pv_ram_1r1w.sv {gold}/pv_intra_pred.sv {gold}/pv_intra_i4.sv {gold}/pv_intra_i8.sv {gold}/pv_intra_skip.sv {gold}/pv_intra_sad.sv {gold}/pv_syn_mvp.sv {gold}/pv_intra_bins.sv {gold}/pv_intra_pcm.sv {gold}/pv_intra_nbr.sv {gold}/pv_intra_rec.sv {gold}/pv_intra.sv --top pv_intra --blackboxed-module pv_intra_i4 --blackboxed-module pv_intra_i8 --blackboxed-module pv_intra_skip --blackboxed-module pv_intra_sad --blackboxed-module pv_intra_nbr --blackboxed-module pv_intra_rec
prep -top pv_intra

[gate]
read_slang -DSYNTHESIS {gate}/pv_pkg.sv {gate}/pv_s3_pkg.sv {gate}/pv_cabac_tables_pkg.sv {gate}/pv_syn_pkg.sv {gate}/sim/fakeregfile_128x64.sv {gate}/sim/fakeregfile_64x64.sv {gate}/sim/fakeregfile_32x46.sv {gate}/pv_ram_1r1w.sv {gate}/pv_intra_pred.sv {gate}/pv_intra_i4.sv {gate}/pv_intra_i8.sv {gate}/pv_intra_skip.sv {gate}/pv_intra_sad.sv {gate}/pv_syn_mvp.sv {gate}/pv_intra_bins.sv {gate}/pv_intra_pcm.sv {gate}/pv_intra_nbr.sv {gate}/pv_intra_rec.sv {gate}/pv_intra.sv --top pv_intra --blackboxed-module pv_intra_i4 --blackboxed-module pv_intra_i8 --blackboxed-module pv_intra_skip --blackboxed-module pv_intra_sad --blackboxed-module pv_intra_nbr --blackboxed-module pv_intra_rec
prep -top pv_intra

# Prove each partition by induction of depth 1, which closes on every partition here.
# The sat strategy is slow on the 8x8 predictor, the plane multipliers, the source row store
# and the request port, so those partitions go straight to bitwuzla.
[strategy sat]
use sat
depth 1
timeout 30
noapply pv_intra.u_pred.o_pred
noapply pv_intra.u_pred.luma_plane_r
noapply pv_intra.u_pred.i8_taps_r
noapply pv_intra.u_pred.flat_r
noapply pv_intra.src_luma_r
noapply pv_intra.o_s3_req

[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 1

# Fall back to PDR on a partition that induction leaves open
[strategy pdr]
use sby
engine abc pdr

[collect *]
join *

[match *]
gold-nomatch gen_row
gate-nomatch gen_row
gold-nomatch gen_chroma
gate-nomatch gen_chroma
gold-nomatch u_pred.i_chroma
gate-nomatch u_pred.i_chroma
gold-nomatch u_pred.i_row
gate-nomatch u_pred.i_row
