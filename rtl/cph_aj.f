+incdir+common
common/cph_rst_sync.sv
common/cph_ram_1r1w.sv
aj/cph_aj_pkg.sv
aj/cph_aj_in.sv
aj/cph_aj_blank.sv
aj/cph_aj_notch_datapath.sv
aj/cph_aj_notch.sv
aj/cph_aj_quant.sv
aj/cph_aj_regs.sv
aj/cph_aj_top.sv
