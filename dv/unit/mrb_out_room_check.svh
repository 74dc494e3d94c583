  // A queue has no room from the cycle after its job end is taken until its record is out, and
  // room in every other cycle that no taken job end of it waits for a record.
