# M063: the same fault as M021, run against another test
source formal/equiv/M021.tcl
