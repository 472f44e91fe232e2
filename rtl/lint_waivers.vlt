`verilator_config

// The platform's RAM macro models are read only to declare the macros.
lint_off -file "*/platforms/asap7/verilog/*"
lint_off -rule SPECIFYIGN -file "*/platforms/asap7/verilog/*"
