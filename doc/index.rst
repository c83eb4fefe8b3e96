iron-vector documentation
=========================

.. toctree::
   :maxdepth: 2

   spec
   interfaces
   gather_scatter
   verification
   sram_edac
