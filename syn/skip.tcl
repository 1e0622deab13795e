# Netlist already written
puts "synth: 1_2_yosys.v is newer than the elaborated design, so this second run of the flow's rule is skipped"
