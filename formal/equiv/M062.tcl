# M062: the same fault as M045, run against another test
source formal/equiv/M045.tcl
