dv/model/crs_model_pkg.sv
dv/model/crs_model.c
dv/model/crs_dsp.c
dv/model/crs_model_dpi.c
dv/model/crs_stream.c
-LDFLAGS -lm
