# Libraries, named by the make include. The standard cells come first, because the first library
# sets the time unit and the macros are in nanoseconds.
read_liberty -dont_use $env(SYNTH_DONT_USE) $env(SYNTH_LIBS)
read_liberty $env(SYNTH_MACRO_LIBS)
foreach lef $env(SYNTH_LEFS) {
  if {[string match *tech* [file tail $lef]]} {
    read_lef -tech $lef
  } else {
    read_lef -library $lef
  }
}
