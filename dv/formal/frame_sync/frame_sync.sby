# Frame sync: slot ownership against the decoder and the DMA, and the count of frame ends and pieces
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/gb_frame_sync.v rtl/gb_fsy_slots.v gb_ram_sp_free.sv gb_frame_sync_formal.sv --top gb_frame_sync_formal
prep -top gb_frame_sync_formal

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_frame_sync.v ../../../rtl/gb_frame_sync.v
rtl/gb_fsy_slots.v ../../../rtl/gb_fsy_slots.v
gb_ram_sp_free.sv ../common/gb_ram_sp_free.sv
gb_frame_sync_formal.sv
