`verilator_config

// the kit's SRAM model is read only to resolve the macro's ports, and it is not project code
lint_off -rule SPECIFYIGN -file "*/libs.ref/sg13g2_sram/verilog/*"
lint_off -file "*/libs.ref/sg13g2_sram/verilog/*"
