-f dv/eject_unit/tb.f
