Quince-PHY
==========

.. toctree::
   :maxdepth: 2

   specification
   interface
   common
   tx_encoder
   header
   pcs_tx
   equalizer
   msd1
   bch_dec
   msd2
   acquisition
   axis
   model
   implementation
   verification
   verification_chains
   mutation
   design_review
   known_issues
