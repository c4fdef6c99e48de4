// Internal checks attached to their units
bind cbg_map_ring cbg_ring_invariants #(.Depth(Depth)) u_invariants (.*);
