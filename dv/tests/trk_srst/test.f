+incdir+../../../rtl/include
../../../rtl/gb_vote_reg.v
../../../rtl/gb_trk_code.v
../../../rtl/gb_trk_chan.v
../../checkers/gb_trk_chan_chk.sv
../../model/gb_rx_front.c
../../model/gb_rx_code.c
../trk_chan/trk_chan_dpi.c
tb_trk_srst.sv
