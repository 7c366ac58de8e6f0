`verilator_config
// the platform's memory models are read only to check the wrapper's ports
lint_off -rule SPECIFYIGN -file "*/platforms/asap7/verilog/*"
lint_off -file "*/platforms/asap7/verilog/*"
