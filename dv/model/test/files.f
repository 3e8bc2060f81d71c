-f dv/model/files.f
dv/model/test/tb_crs_model_dpi.sv
