# Settings shared by the synthesis steps

yosys -import

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top [env_or RTM_TOP rtm_top]
set out_dir $::env(RTM_OUT)
set std_libs $::env(RTM_STD_LIBS)
set dff_lib $::env(RTM_DFF_LIB)
set macro_libs $::env(RTM_MACRO_LIBS)
set dont_use $::env(RTM_DONT_USE)
set period $::env(RTM_PERIOD)

# Read the macros as black boxes and the cells for the statistics
proc read_cell_libs {} {
  foreach lib $::macro_libs {
    read_liberty -lib $lib
  }
  foreach lib $::std_libs {
    read_liberty -lib -ignore_miss_dir -setattr liberty_cell $lib
  }
}

# Read the kept module names, one a line
proc read_list {path} {
  set file [open $path r]
  set names [split [string trim [read $file]] "\n"]
  close $file
  return $names
}
