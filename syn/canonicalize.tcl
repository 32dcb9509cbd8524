# Units kept as modules, channel parameters checked

set design $::env(DESIGN_NAME)

# A unit is an instance with at most three u_ levels in its path from the
# top of the whole build, for example g_pc[0].u_channel.u_sched.u_rdq. Each
# is kept as a module so that its cells carry its path, and everything below
# it is flattened into it. Module names end in the instance path, and the
# channel run starts one level down.
set unit_depth [expr {$design eq "ilo_channel" ? 2 : 3}]
foreach module [tee -q -s result.string select -list-mod *] {
  if {![regexp "^\\S+\\\$$design\\.(\\S+)\$" $module - path]} {
    continue
  }
  if {[llength [regexp -all -inline {(?:^|\.)u_} $path]] <= $unit_depth} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
    puts "Keeping unit $path"
  }
}

# The channel netlist is mapped once with ILO_CHANNEL_PARAMS, so every
# instance must carry exactly those values. OpenSTA reads no parameters on an
# instance, so all of them are removed once checked.
if {$design eq "ilo_channel" || "ilo_channel" ni $::env(SYNTH_BLACKBOXES)} {
  return
}
set channels [tee -q -s result.string select -list $design/t:ilo_channel]
if {[llength $channels] == 0} {
  error "no ilo_channel instance in $design"
}
set names {}
foreach path $channels {
  set cell [lindex [split $path /] 1]
  dict for {name value} $::env(ILO_CHANNEL_PARAMS) {
    set found [rtlil::get_param -uint $design $cell $name]
    if {$found != $value} {
      error "$cell has $name = $found, the channel netlist is built with $value"
    }
  }
  puts "Channel $cell matches $::env(ILO_CHANNEL_PARAMS)"
  foreach {- name} [regexp -all -inline -line {^\s+parameter \\(\S+) } \
                      [tee -q -s result.string dump $path]] {
    dict set names $name 1
  }
}
foreach name [dict keys $names] {
  setparam -unset $name $design/t:ilo_channel
}
