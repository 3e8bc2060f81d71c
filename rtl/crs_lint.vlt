`verilator_config

// the kit's SRAM model is read only to resolve the macro's ports, and it is not project code
lint_off -rule SPECIFYIGN -file "*/libs.ref/sg13g2_sram/verilog/*"
lint_off -file "*/libs.ref/sg13g2_sram/verilog/*"

// unit outputs that no other unit reads in this release: the clip flag (the feature unit tests rails
// on the ring samples itself), the front end's init status (its input line covers its own sweep), the
// threshold port's response strobe (the feature unit uses the fixed latency) and the drop pulse (the
// slot is freed through drop_free and counted through cnt_drop_desc)
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_top.v" -match "*'fe_clip'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_top.v" -match "*'fe_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_top.v" -match "*'thr_rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_top.v" -match "*'ev_drop'*"

// the codec and the wrapper each carry the check-width function, and where Verilator inlines a
// narrow codec into the wrapper the codec's copy is reported as hiding the wrapper's
lint_off -rule VARHIDDEN -file "*rtl/crs_secded_*.v" -match "*'check_width'*"

