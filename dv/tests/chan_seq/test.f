+incdir+../../../rtl/include
../../../rtl/gb_chan_seq.v
../../checkers/gb_chan_seq_chk.sv
tb_chan_seq.sv
