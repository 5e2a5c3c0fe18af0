rtl/dn/ume_dn_fifo.sv
rtl/dn/ume_dn_arbiter.sv
rtl/dn/ume_dn_channels.sv
