// Repair hooks of the top testbench
