# A unit of the layout that has no reset port has no exception to remove.
if { [llength [get_ports -quiet rst]] > 0 } {
  unset_path_exceptions -from [get_ports rst]
}
