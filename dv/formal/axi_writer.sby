[tasks]
bmc

[options]
mode bmc
depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang crs_axi_writer.v crs_axi_writer_formal.sv --top crs_axi_writer_formal
prep -top crs_axi_writer_formal

[files]
rtl/crs_axi_writer.v
dv/formal/crs_axi_writer_formal.sv
