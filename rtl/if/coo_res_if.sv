// Resolution broadcast from T4 to every operation source.
interface coo_res_if;
  import coo_pkg::*;

  res_t      res;
  set_tags_t set_tags;  // set state after the operation
  free_map_t free_map;

  modport pipe(output res, output set_tags, output free_map);
  modport sink(input res, input set_tags, input free_map);
endinterface
