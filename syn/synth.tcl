# Synthesis step of the flow, run as its SYNTH_SCRIPT after elaboration
exec $::env(PYTHON_EXE) [file join [file dirname [info script]] synth.py] >@ stdout 2>@ stderr
