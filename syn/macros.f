-v ${FLOW_HOME}/platforms/asap7/verilog/fakeram_256x128.v
-v ${FLOW_HOME}/platforms/asap7/verilog/fakeram_256x64.v
-v ${FLOW_HOME}/platforms/asap7/verilog/fakeram7_64x256.sv
-v ${FLOW_HOME}/platforms/asap7/verilog/fakeram7_128x64.sv
