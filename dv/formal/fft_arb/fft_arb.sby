# FFT job arbiter: one owner, DR-1 and the grant bounds
[tasks]
safety
bound

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang -I rtl/include rtl/gb_fft_arb.v gb_fft_arb_formal.sv --top gb_fft_arb_formal
bound: read_slang -DGRANT_BOUND -I rtl/include rtl/gb_fft_arb.v gb_fft_arb_formal.sv --top gb_fft_arb_formal
prep -top gb_fft_arb_formal

[files]
rtl/gb_fft_arb.v ../../../rtl/gb_fft_arb.v
gb_fft_arb_formal.sv
